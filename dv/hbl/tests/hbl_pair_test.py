# =============================================================================
# hbl_pair_test.py : pair tests of the link controller
# =============================================================================

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge, Timer

from hbl_env import (CNT_CRC_ERR, CNT_LANES_REPAIRED, CNT_REPLAY, CNT_RETRAIN,
                     CNT_SB_MISMATCH, CNT_TRAIN_FAIL, CTRL, ERR_THRESHOLD,
                     ERR_WINDOW, IRQ_COUNTER_SAT, IRQ_ENABLE, IRQ_LINK_DOWN,
                     IRQ_MAP_CHANGED, IRQ_STATUS, LANE_DISABLE0,
                     LANE_ERR_LIMIT, REPLAY_TIMEOUT, REPLAY_TIMEOUT_DEFAULT,
                     RESET_STATE, RESET_VALUES, RX_MAP0, STATUS,
                     STATUS_ACTIVE, STATUS_DOWN, STEP_TIMEOUT, TRAIN_CYCLES,
                     TRAIN_LEN, TRAIN_RETRIES, TX_MAP0, PairEnv, TestFailure,
                     read_int)
from hbl_frame import SB_W, Flit, sb_fields, sb_pack
from hbl_lanes import (BRIDGE_AND, BRIDGE_OR, GROUP_PHYS, LONG_MSG_W,
                       MSG_ACTIVE, MSG_MAP, MSG_READY, MSG_TRAIN, OPEN,
                       PHYS_LANES, SB_FIRST_LSB, SB_SECOND_LSB, SHORT_MSG_W,
                       STUCK0, STUCK1, decode_message, disable_words,
                       empty_map, encode_message, expected_map, failed_lanes,
                       map_from_registers, map_lanes_repaired, map_registers)

LINK_ACTIVE_STATE = 4
CRC_LANE = 0


def physical(logical):
    """Physical lane of a logical lane under an empty map."""
    return GROUP_PHYS * (logical // 32) + logical % 32


def serial_of(frame):
    return Flit.unpack(frame.flit).data & 0xFFFFFFFF


async def started(dut, name, **kwargs):
    env = PairEnv(dut, name)
    await env.start(**kwargs)
    return env


async def check_maps(env, expected_ab, expected_ba):
    """A's receive map is the B-to-A direction's, its transmit map the A-to-B
    direction's, and the other way round at B."""
    wanted = {("a", RX_MAP0): expected_ba, ("a", TX_MAP0): expected_ab,
              ("b", RX_MAP0): expected_ab, ("b", TX_MAP0): expected_ba}
    for (side, base), repair_map in wanted.items():
        seen = await env.read_map(side, base)
        if seen != map_registers(repair_map):
            env.error("%s %s is %s, expected %s" % (
                side, "RX_MAP" if base == RX_MAP0 else "TX_MAP",
                map_from_registers(seen), repair_map))
    env.raise_errors()


async def expect_register(env, side, address, expected, what):
    value = await env.read(side, address)
    if value != expected:
        env.error("%s %s reads 0x%x, expected 0x%x" % (side, what, value, expected))


async def wait_retrained(env, limit=8000):
    """Waits until a training has started and both halves are active again."""
    await env.wait_until(lambda: not env.both_active(), limit, "a training")
    await env.wait_active(limit)


def start_traffic(env, count, load=0.7, vcs=(0, 1, 2, 3), delay=(2, 8)):
    for link in env.links.values():
        link.sender.start(count, load, vcs)
        link.receiver.delay = delay


async def enable_irqs(env, mask):
    for side in "ab":
        await env.write(side, IRQ_ENABLE, mask)


# -----------------------------------------------------------------------------
# Reset, registers and first cycle
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_reset_values(dut):
    env = await started(dut, "reset_values", reset_cycles=8)
    await env.wait_active()
    await env.cycles(10)
    for side in "ab":
        for address, value in RESET_VALUES.items():
            if value is not None:
                await expect_register(env, side, address, value, "register 0x%03x" % address)
        status = await env.read(side, STATUS)
        if status & 0x7 != LINK_ACTIVE_STATE or not status & STATUS_ACTIVE or status & STATUS_DOWN:
            env.error("%s STATUS 0x%x while active" % (side, status))
        for address in (CNT_CRC_ERR, CNT_REPLAY, CNT_RETRAIN, CNT_TRAIN_FAIL, CNT_SB_MISMATCH,
                        CNT_LANES_REPAIRED, IRQ_STATUS):
            await expect_register(env, side, address, 0, "register 0x%03x after a clean training" % address)
        if await env.read(side, TRAIN_CYCLES) == 0:
            env.error("%s TRAIN_CYCLES is zero after a training" % side)
    await check_maps(env, empty_map(), empty_map())
    env.raise_errors()


@cocotb.test()
async def test_first_cycle(dut):
    """A flit on both node ports and an APB transfer on both halves in the
    first cycle out of reset, at start and after a reset in mid-traffic."""
    env = PairEnv(dut, "first_cycle")

    def flits_first(env):
        env.links["ab"].sender.force(1)
        env.links["ba"].sender.force(2)

    await env.start(before_release=flits_first)
    await first_cycle_apb(env)
    await env.wait_active()
    await env.drain(4000)
    await expect_register(env, "b", IRQ_ENABLE, 0x5, "IRQ_ENABLE written in the first cycle")

    start_traffic(env, 400, load=0.8)
    await env.cycles(150)
    await env.restart(bond=False, before_release=flits_first)
    await first_cycle_apb(env)
    await env.wait_active()
    await env.drain(4000)
    await expect_register(env, "b", IRQ_ENABLE, 0x5, "IRQ_ENABLE written in the first cycle")
    env.raise_errors()


async def first_cycle_apb(env):
    """Setup phases in the first cycle out of reset: a read of TRAIN_LEN at A
    and a write of IRQ_ENABLE at B, each completing with no wait state."""
    dut = env.dut
    await Timer(500, unit="ps")
    for side, write, address, data in (("a", 0, TRAIN_LEN, 0), ("b", 1, IRQ_ENABLE, 0x5)):
        getattr(dut, side + "_apb_psel").value = 1
        getattr(dut, side + "_apb_penable").value = 0
        getattr(dut, side + "_apb_pwrite").value = write
        getattr(dut, side + "_apb_paddr").value = address
        getattr(dut, side + "_apb_pwdata").value = data
        getattr(dut, side + "_apb_pstrb").value = 0xF
    await RisingEdge(dut.clk_i)
    await Timer(1, unit="ns")
    for side in "ab":
        getattr(dut, side + "_apb_penable").value = 1
    await FallingEdge(dut.clk_i)
    for side in "ab":
        if read_int(getattr(dut, side + "_apb_pready"), side + "_apb_pready") != 1:
            env.error("%s: PREADY low in the access phase of a transfer set up in the first cycle" % side)
        if read_int(getattr(dut, side + "_apb_pslverr"), side + "_apb_pslverr") != 0:
            env.error("%s: PSLVERR on a first-cycle transfer" % side)
    value = read_int(dut.a_apb_prdata, "a_apb_prdata")
    if value != 1024:
        env.error("TRAIN_LEN read in the first cycle returned %d" % value)
    await RisingEdge(dut.clk_i)
    await Timer(1, unit="ns")
    for side in "ab":
        getattr(dut, side + "_apb_psel").value = 0
        getattr(dut, side + "_apb_penable").value = 0
        getattr(dut, side + "_apb_pwrite").value = 0
    env.raise_errors()


@cocotb.test()
async def test_registers(dut):
    env = await started(dut, "registers")
    await env.wait_active()
    for side in "ab":
        for address, value in ((TRAIN_LEN, 777), (TRAIN_RETRIES, 5), (LANE_ERR_LIMIT, 17),
                               (REPLAY_TIMEOUT, 99), (ERR_WINDOW, 2000), (ERR_THRESHOLD, 40),
                               (STEP_TIMEOUT, 5000), (IRQ_ENABLE, 6)):
            await env.write(side, address, value)
            await expect_register(env, side, address, value, "register 0x%03x" % address)
            await env.write(side, address, RESET_VALUES[address])
        for word in range(15):
            value = 0x5A5A5A5A & (0x0FFFFFFF if word == 14 else 0xFFFFFFFF)
            await env.write(side, LANE_DISABLE0 + 4 * word, value)
            await expect_register(env, side, LANE_DISABLE0 + 4 * word, value, "LANE_DISABLE%d" % word)
            await env.write(side, LANE_DISABLE0 + 4 * word, 0)

        # Counters are writable
        for address in (CNT_CRC_ERR, CNT_REPLAY, CNT_RETRAIN, CNT_TRAIN_FAIL, CNT_SB_MISMATCH,
                        CNT_LANES_REPAIRED):
            await env.write(side, address, 0x1234)
            await expect_register(env, side, address, 0x1234, "counter 0x%03x" % address)
            await env.write(side, address, 0)

        # Errors: read-only registers, partial strobes, unmapped addresses
        for address in (STATUS, TRAIN_CYCLES, RX_MAP0, TX_MAP0 + 8):
            before = await env.read(side, address)
            await env.write(side, address, 0xFFFFFFFF, error=True)
            await expect_register(env, side, address, before, "read-only register 0x%03x" % address)
        await env.write(side, TRAIN_LEN, 55, error=True, strobe=0x1)
        await expect_register(env, side, TRAIN_LEN, 1024, "TRAIN_LEN after a partial-strobe write")
        for address in (0x030, 0x03C, 0x07C, 0x09C, 0x0BC, 0x0D8, 0xFFC):
            await env.write(side, address, 0xFFFFFFFF, error=True)
            value = await env.apb[side].read(address, error_expected=True)
            if int(value) != 0:
                env.error("%s unmapped 0x%03x reads 0x%x" % (side, address, int(value)))
        await expect_register(env, side, CTRL, 0, "CTRL")
    if not env.both_active():
        env.error("a register access took the link out of active")
    env.raise_errors()


@cocotb.test()
async def test_reset_traffic(dut):
    """Fabric reset while traffic runs on an active link and again during
    training, with a flit and an APB transfer in the first cycle after."""
    env = await started(dut, "reset_traffic")
    await env.wait_active()
    start_traffic(env, 100000, load=0.8)
    await env.cycles(300 + env.rng.randrange(100))

    def first(env):
        env.links["ab"].sender.force(0)
        env.links["ba"].sender.force(3)

    await env.restart(bond=False, before_release=first)
    await first_cycle_apb(env)
    start_traffic(env, 100000, load=0.8)
    await env.cycles(500)
    await env.restart(bond=False, before_release=first)
    await first_cycle_apb(env)
    await env.wait_active()
    start_traffic(env, 1500, load=0.8)
    await env.drain(20000)


# -----------------------------------------------------------------------------
# Traffic, latency and throughput
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_traffic(dut):
    env = await started(dut, "traffic")
    env.sb_random = True
    await env.wait_active()
    await env.cycles(4)
    env.set_exact()
    start_traffic(env, 3000, load=0.75)
    await env.drain(20000)
    for link in env.links.values():
        if len(link.scoreboard.flit_latency) != 3000:
            env.error("%s: %d flits measured" % (link.name, len(link.scoreboard.flit_latency)))
    for side in "ab":
        for address in (CNT_CRC_ERR, CNT_REPLAY, CNT_RETRAIN, CNT_SB_MISMATCH):
            await expect_register(env, side, address, 0, "counter 0x%03x on an error-free link" % address)
    await env.check_error_counts("on an error-free link", sideband=True)
    env.raise_errors()


@cocotb.test()
async def test_zero_load(dut):
    """Single flits and credits far apart: exactly two cycles more than a
    direct link, which presents a flit and a credit in the cycle sent."""
    env = await started(dut, "zero_load")
    await env.wait_active()
    await env.cycles(4)
    env.set_exact()
    start = env.cycle + 5
    for index in range(64):
        vc = index % 4
        env.links["ab"].sender.schedule(start + 20 * index, vc)
        env.links["ba"].sender.schedule(start + 20 * index + 10, 3 - vc)
    for link in env.links.values():
        link.receiver.delay = (3, 3)
    await env.drain(4000)
    for link in env.links.values():
        flits = link.scoreboard.flit_latency
        credits = link.scoreboard.credit_latency
        if flits != [2] * 64 or credits != [2] * 64:
            env.error("%s: flit latencies %s, credit latencies %s" % (
                link.name, sorted(set(flits)), sorted(set(credits))))
    env.raise_errors()


async def throughput(env, vcs, window, expected):
    for link in env.links.values():
        link.sender.start(100000, 1.0, vcs)
        link.receiver.delay = (2, 2)
    await env.cycles(200)
    first = env.cycle
    await env.cycles(window)
    last = env.cycle
    for link in env.links.values():
        count = sum(1 for cycle in link.scoreboard.delivered_cycle if first < cycle <= last)
        env.log.info("%s: %d flits in %d cycles on VCs %s", link.name, count, window, vcs)
        if count != expected:
            env.error("%s: %d flits in %d cycles on VCs %s, expected %d" % (
                link.name, count, window, list(vcs), expected))
        link.sender.remaining = 0
    await env.drain(4000)


@cocotb.test()
async def test_throughput_one_vc(dut):
    """One VC: the credit loop of nine cycles carries eight flits."""
    env = await started(dut, "throughput_one_vc")
    await env.wait_active()
    env.set_exact()
    await throughput(env, (0,), 900, 800)
    env.raise_errors()


@cocotb.test()
async def test_throughput_two_vcs(dut):
    env = await started(dut, "throughput_two_vcs")
    await env.wait_active()
    env.set_exact()
    await throughput(env, (0, 1), 900, 900)
    env.raise_errors()


# -----------------------------------------------------------------------------
# Random flips
# -----------------------------------------------------------------------------
async def flips(env, period, count):
    await env.wait_active()
    start_traffic(env, count, load=0.8)
    for link in env.links.values():
        link.set_flips(period)
    await env.wait_until(lambda: all(link.sender.idle() for link in env.links.values()),
                         count * 4, "every flit sent")
    for link in env.links.values():
        link.set_flips(0)
    await env.drain(20000)
    for link in env.links.values():
        env.log.info("%s: %d frames corrupted, %d bad frames counted by the model, flit latency "
                     "at most %d cycles", link.name, link.flip_events, link.counters.crc_errors,
                     max(link.scoreboard.flit_latency))
        if link.flip_events == 0:
            env.error("%s: no frame was corrupted" % link.name)
        # Every counted bad frame must be one that the bond model corrupted
        if link.counters.flip_errors != link.counters.crc_errors:
            env.error("%s: %d corrupted frames checked while counting, but %d bad frames" % (
                link.name, link.counters.flip_errors, link.counters.crc_errors))
        await expect_register(env, link.sink, CNT_CRC_ERR, link.counters.crc_errors,
                              "CNT_CRC_ERR")
        await expect_register(env, link.sink, CNT_RETRAIN, 0, "CNT_RETRAIN below the error threshold")
    env.raise_errors()


@cocotb.test()
async def test_flips_1000(dut):
    env = await started(dut, "flips_1000")
    await flips(env, 1000, 12000)


@cocotb.test()
async def test_flips_100(dut):
    env = await started(dut, "flips_100")
    await flips(env, 100, 6000)


@cocotb.test()
async def test_train_under_flips(dut):
    """Random flips at one frame in a hundred on every data lane through the
    reset training and two retrains mark no lane, and a stuck lane added to
    them is the only lane marked."""
    env = PairEnv(dut, "train_under_flips")
    stuck = GROUP_PHYS * 6 + 19

    def inject(env):
        env.links["ab"].add_fault(0, stuck, STUCK0, 0)
        for link in env.links.values():
            link.set_flips(100, range(PHYS_LANES))

    await env.start(before_release=inject)
    expected_ab = expected_map({stuck})
    env.links["ab"].tx_map = expected_ab
    await env.wait_active()
    await check_maps(env, expected_ab, empty_map())
    start_traffic(env, 3000, load=0.6)
    for side in "ab":
        await env.cycles(300)
        await env.write(side, CTRL, 1)
        await wait_retrained(env)
        await check_maps(env, expected_ab, empty_map())
    for link in env.links.values():
        link.set_flips(0)
    await env.drain(20000)
    for side in "ab":
        await expect_register(env, side, CNT_TRAIN_FAIL, 0, "CNT_TRAIN_FAIL under random flips")


# -----------------------------------------------------------------------------
# Lane repair
# -----------------------------------------------------------------------------
def random_faults(rng, kinds, groups, per_group=(1, 2)):
    """Faults in a few groups, at most two failed lanes in each."""
    faults = []
    for group in rng.sample(range(14), groups):
        positions = rng.sample(range(GROUP_PHYS), rng.randint(*per_group))
        for position in positions:
            faults.append((GROUP_PHYS * group + position, rng.choice(kinds)))
    return faults


async def repair_from_reset(env, faults_ab, faults_ba, late=None):
    """Trains with faults from reset and checks the maps; counter checks
    go to late, when given, so that the later steps of a test still run."""
    def inject(env):
        for name, faults in (("ab", faults_ab), ("ba", faults_ba)):
            link = env.links[name]
            for slot, (lane, kind) in enumerate(faults):
                link.add_fault(slot, lane, kind, 0)

    expected_ab = expected_map(failed_lanes(faults_ab))
    expected_ba = expected_map(failed_lanes(faults_ba))
    assert expected_ab is not None and expected_ba is not None, "faults leave a group unrepairable"
    await env.restart(bond=True, before_release=inject)
    env.links["ab"].tx_map = expected_ab
    env.links["ba"].tx_map = expected_ba
    await env.wait_active()
    await check_maps(env, expected_ab, expected_ba)
    await expect_register(env, "b", CNT_LANES_REPAIRED, map_lanes_repaired(expected_ab), "CNT_LANES_REPAIRED")
    await expect_register(env, "a", CNT_LANES_REPAIRED, map_lanes_repaired(expected_ba), "CNT_LANES_REPAIRED")
    changed = IRQ_MAP_CHANGED if map_lanes_repaired(expected_ab) + map_lanes_repaired(expected_ba) else 0
    for side in "ab":
        await expect_register(env, side, IRQ_STATUS, changed, "IRQ_STATUS after training")
    start_traffic(env, 1500, load=0.8)
    await env.drain(20000)
    for link in env.links.values():
        side = link.sink
        count = await env.read(side, CNT_CRC_ERR)
        if count != 0 or link.counters.crc_errors != 0:
            text = "%s CNT_CRC_ERR %d after a repair with no error on the lanes in use, model %d" % (
                side, count, link.counters.crc_errors)
            if late is None:
                env.error(text)
            else:
                late.append("cycle %d: %s" % (env.cycle, text))


@cocotb.test()
async def test_repair_at_reset(dut):
    env = await started(dut, "repair_at_reset")
    await env.wait_active()
    late = []
    for _ in range(3):
        faults_ab = random_faults(env.rng, (STUCK0, STUCK1, OPEN), 6)
        faults_ba = random_faults(env.rng, (STUCK0, STUCK1, OPEN), 6)
        env.log.info("faults A to B %s, B to A %s", faults_ab, faults_ba)
        await repair_from_reset(env, faults_ab, faults_ba, late)
    # Two failed lanes in each of eight groups
    faults_ab = random_faults(env.rng, (STUCK0, STUCK1, OPEN), 14, (2, 2))
    faults_ba = random_faults(env.rng, (STUCK0, STUCK1, OPEN), 14, (2, 2))
    await repair_from_reset(env, faults_ab[:16], faults_ba[:16], late)
    env.errors.extend(late)
    env.raise_errors()


@cocotb.test()
async def test_repair_bridges_at_reset(dut):
    env = await started(dut, "repair_bridges_at_reset")
    await env.wait_active()
    # A bridge inside a group fails two of its lanes, one across a group
    # boundary fails one lane in each
    faults_ab = [(GROUP_PHYS * 1 + 4, BRIDGE_AND), (GROUP_PHYS * 3 + 32, BRIDGE_OR),
                 (GROUP_PHYS * 5 + 33, BRIDGE_AND), (GROUP_PHYS * 9, BRIDGE_OR)]
    faults_ba = [(GROUP_PHYS * 0 + 10, BRIDGE_OR), (GROUP_PHYS * 7 + 33, BRIDGE_OR),
                 (GROUP_PHYS * 12 + 20, BRIDGE_AND), (PHYS_LANES - 1, BRIDGE_AND)]
    await repair_from_reset(env, faults_ab, faults_ba)


@cocotb.test()
async def test_repair_mid_traffic(dut):
    """Failed lanes appear on an active link under traffic: the error window
    starts a retrain, which repairs them with no flit lost."""
    env = await started(dut, "repair_mid_traffic")
    await env.wait_active()
    start_traffic(env, 6000, load=0.8)
    await env.cycles(200)
    faults = {
        "ab": [(physical(3), STUCK1), (physical(17), OPEN), (physical(64 + 10), BRIDGE_AND),
               (physical(5 * 32 + 7), STUCK0)],
        "ba": [(physical(9), STUCK0), (physical(40), STUCK1), (physical(8 * 32 + 1), BRIDGE_OR),
               (physical(9 * 32 + 30), OPEN)],
    }
    now = env.links["ab"].signal("cycle")
    start = read_int(now, "ab_cycle") + 20
    expected = {}
    for name, lanes in faults.items():
        link = env.links[name]
        for slot, (lane, kind) in enumerate(lanes):
            link.add_fault(slot, lane, kind, start)
        expected[name] = expected_map(failed_lanes(lanes))
        assert expected[name] is not None, "faults of %s leave a group unrepairable" % name
        link.next_map = expected[name]
    await wait_retrained(env)
    await env.drain(40000)
    await check_maps(env, expected["ab"], expected["ba"])
    for side in "ab":
        retrains = await env.read(side, CNT_RETRAIN)
        if retrains < 1:
            env.error("%s CNT_RETRAIN %d after a repair" % (side, retrains))
        status = await env.read(side, IRQ_STATUS)
        if not status & IRQ_MAP_CHANGED:
            env.error("%s IRQ_STATUS 0x%x lacks MAP_CHANGED after a repair" % (side, status))
    env.raise_errors()


@cocotb.test()
async def test_third_lane_down(dut):
    """Three failed lanes in one group: the link goes down on both halves
    with its interrupt, and nothing corrupted is delivered."""
    env = await started(dut, "third_lane_down")
    await env.wait_active()

    # Present at reset
    def inject(env):
        for slot, position in enumerate((3, 15, 30)):
            env.links["ab"].add_fault(slot, GROUP_PHYS * 4 + position, STUCK1, 0)

    await env.restart(bond=True, before_release=inject)
    await enable_irqs(env, IRQ_LINK_DOWN)
    start_traffic(env, 100000, load=0.5)
    await wait_down(env, 40000)
    before = [link.scoreboard.delivered for link in env.links.values()]
    await env.cycles(500)
    after = [link.scoreboard.delivered for link in env.links.values()]
    if before != after:
        env.error("flits delivered on a down link")
    await expect_register(env, "b", CNT_TRAIN_FAIL, 4, "CNT_TRAIN_FAIL after the retries")

    # Appearing in mid-traffic
    await env.restart(bond=True)
    await env.wait_active()
    await enable_irqs(env, IRQ_LINK_DOWN)
    start_traffic(env, 100000, load=0.7)
    await env.cycles(300)
    start = read_int(env.links["ba"].signal("cycle"), "ba_cycle") + 10
    for slot, position in enumerate((0, 1, 2)):
        env.links["ba"].add_fault(slot, GROUP_PHYS * 0 + position, OPEN, start)
    await wait_down(env, 60000)
    env.raise_errors()


async def wait_down(env, limit):
    """Polls both halves until each reports down with its interrupt."""
    for _ in range(limit // 200):
        down = [(await env.read(side, STATUS)) & STATUS_DOWN for side in "ab"]
        if all(down):
            break
        await env.cycles(200)
    else:
        raise TestFailure("watchdog: link not down on both halves within %d cycles" % limit)
    for side in "ab":
        if read_int(getattr(env.dut, side + "_irq_o"), side + "_irq_o") != 1:
            env.error("%s: irq_o low on a down link with LINK_DOWN enabled" % side)
        status = await env.read(side, IRQ_STATUS)
        if not status & IRQ_LINK_DOWN:
            env.error("%s: IRQ_STATUS 0x%x lacks LINK_DOWN" % (side, status))
        if env.active[side]:
            env.error("%s: link_active_o high on a down link" % side)
    env.raise_errors()


@cocotb.test()
async def test_management_lanes(dut):
    """Three of four management lanes bad in each direction."""
    env = await started(dut, "management_lanes")
    await env.wait_active()
    late = []
    faults_ab = [(PHYS_LANES + 0, STUCK0), (PHYS_LANES + 1, STUCK1), (PHYS_LANES + 3, OPEN),
                 (GROUP_PHYS * 2 + 5, STUCK1)]
    faults_ba = [(PHYS_LANES + 1, OPEN), (PHYS_LANES + 2, STUCK0), (PHYS_LANES + 3, STUCK1),
                 (GROUP_PHYS * 6 + 33, STUCK1)]
    await repair_from_reset(env, faults_ab, faults_ba, late)

    start_traffic(env, 2000, load=0.8)
    await env.cycles(200)
    writes = [cocotb.start_soon(env.write(side, CTRL, 1)) for side in "ab"]
    for write in writes:
        await write
    await wait_retrained(env)
    await env.drain(20000)
    await check_maps(env, expected_map(failed_lanes(faults_ab)), expected_map(failed_lanes(faults_ba)))
    env.errors.extend(late)
    env.raise_errors()


@cocotb.test()
async def test_lane_disable(dut):
    """Lanes marked failed by software count as failed at the next training.
    The mask of a half is taken as marking lanes of its incoming direction."""
    await lane_disable(dut, "lane_disable", both=False)


@cocotb.test()
async def test_lane_disable_both(dut):
    """The same, with the retrain requested on both halves in one cycle."""
    await lane_disable(dut, "lane_disable_both", both=True)


async def lane_disable(dut, name, both):
    env = await started(dut, name)
    await env.wait_active()
    disabled = {"b": [5, GROUP_PHYS + 33, GROUP_PHYS * 7 + 12, GROUP_PHYS * 7 + 20],
                "a": [100, PHYS_LANES - 1]}
    for side, lanes in disabled.items():
        for word, value in enumerate(disable_words(lanes)):
            if value:
                await env.write(side, LANE_DISABLE0 + 4 * word, value)
    expected_ab = expected_map(set(), disabled["b"])
    expected_ba = expected_map(set(), disabled["a"])
    env.links["ab"].next_map = expected_ab
    env.links["ba"].next_map = expected_ba
    start_traffic(env, 2000, load=0.8)
    await env.cycles(100)
    writes = [cocotb.start_soon(env.write(side, CTRL, 1)) for side in ("ab" if both else "a")]
    for write in writes:
        await write
    await wait_retrained(env)
    await env.drain(20000)
    await check_maps(env, expected_ab, expected_ba)
    await expect_register(env, "b", CNT_LANES_REPAIRED, 4, "CNT_LANES_REPAIRED")
    await expect_register(env, "a", CNT_LANES_REPAIRED, 2, "CNT_LANES_REPAIRED")
    env.raise_errors()


# -----------------------------------------------------------------------------
# Retraining
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_retrain_software(dut):
    env = await started(dut, "retrain_software")
    env.sb_random = True
    await env.wait_active()
    start_traffic(env, 4000, load=0.8)
    await env.cycles(300)
    await env.write("a", CTRL, 1)
    await expect_register(env, "a", CTRL, 0, "CTRL after a retrain request")
    await wait_retrained(env)
    await env.cycles(200)
    await env.write("b", CTRL, 1)
    await wait_retrained(env)
    await env.drain(20000)
    for side in "ab":
        await expect_register(env, side, CNT_RETRAIN, 2, "CNT_RETRAIN after two requests")
        await expect_register(env, side, IRQ_STATUS, 0, "IRQ_STATUS after trainings with the same map")
        # One activation out of reset and one per request, with no retrain
        # while frames flow
        edges = env.activity_edges(side)
        if len(edges) != 3:
            env.error("%s became active %d times, expected 3 (activity from cycle %s)" % (
                side, len(edges), edges))
    # The peer of each request counts the checks before its run trigger
    await env.check_error_counts("after two one-sided requests")
    env.raise_errors()


@cocotb.test()
async def test_retrain_during_replay(dut):
    """A run of lost frames starts a retrain by the in-a-row trigger while the
    transmitter replays, and a software request lands during a replay."""
    env = await started(dut, "retrain_during_replay")
    await env.wait_active()
    start_traffic(env, 5000, load=0.9)
    await env.cycles(200)

    window = (env.cycle + 2, env.cycle + 42)
    env.links["ab"].corrupt_blind = lambda env, link: CRC_LANE if window[0] <= env.cycle < window[1] else None
    await wait_retrained(env)
    env.links["ab"].corrupt_blind = None
    await env.cycles(300)

    drops = {"left": 3}

    def drop_flits(env, link, frame):
        if frame.has_flit() and drops["left"] > 0:
            drops["left"] -= 1
            return CRC_LANE
        return None

    env.links["ab"].corrupt_plan = drop_flits
    await env.wait_until(lambda: drops["left"] == 0, 2000, "three flit frames dropped")
    await env.write("b", CTRL, 1)
    env.links["ab"].corrupt_plan = None
    await wait_retrained(env)
    await env.drain(20000)
    retrains = await env.read("b", CNT_RETRAIN)
    if retrains != 2:
        env.error("B CNT_RETRAIN %d, expected 2" % retrains)
    env.raise_errors()


# -----------------------------------------------------------------------------
# Sequence wrap under replays
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_sequence_wrap(dut):
    """Acks held back so that flits 60 to 63 of a wrap are unacknowledged
    when flit 64 is written, and the flit of number 60 lost on its first
    sending, over several wraps of the sequence numbers."""
    env = await started(dut, "sequence_wrap")
    await env.wait_active()
    state = {"sent": {}, "offset": None, "acked": 0, "reached": 0, "dropped": set()}
    ab = env.links["ab"]
    ba = env.links["ba"]

    def watch_ab(env, link, frame):
        if not frame.has_flit():
            return
        serial = serial_of(frame)
        if state["offset"] is None:
            state["offset"] = (frame.seq - serial) % 64
        if (serial + state["offset"]) % 64 != frame.seq:
            env.error("flit %d sent under number %d" % (serial, frame.seq))
        first = serial not in state["sent"]
        state["sent"].setdefault(serial, []).append(env.cycle)
        if first and serial % 64 == 0 and serial > 0 and state["acked"] <= serial - 4:
            state["reached"] += 1

    def drop_ab(env, link, frame):
        if frame.has_flit():
            serial = serial_of(frame)
            if serial % 64 in (60, 61) and serial not in state["dropped"]:
                state["dropped"].add(serial)
                return CRC_LANE
        return None

    def hold_acks(env, link, frame):
        # Drops frames toward A in bursts; the acks of the frames let through
        # are followed, converted to flit numbers
        if env.cycle % 24 < 12:
            return CRC_LANE
        if state["offset"] is not None:
            acked = state["acked"]
            step = (frame.ack - (acked + state["offset"])) % 64
            if step <= 20:
                state["acked"] = acked + step
        return None

    # The frames held back toward A would reach the error threshold of A's
    # window, so A's threshold is set past the window
    await env.write("a", ERR_THRESHOLD, 0xFFFF)
    ab.frame_watch = watch_ab
    ab.corrupt_plan = drop_ab
    ba.corrupt_plan = hold_acks
    ab.sender.start(640, 1.0, (0, 1))
    ab.receiver.delay = (2, 4)
    await env.wait_until(lambda: ab.sender.idle(), 20000, "640 flits sent")
    ab.corrupt_plan = None
    ba.corrupt_plan = None
    await env.drain(20000)
    env.log.info("wraps with four flits unacknowledged at number 0: %d", state["reached"])
    if state["reached"] < 3:
        env.error("only %d wraps reached flit 64 with flits 60 to 63 unacknowledged" % state["reached"])
    resent = [serial for serial in state["dropped"] if len(state["sent"].get(serial, [])) < 2]
    if resent:
        env.error("dropped flits %s never sent again" % resent)
    env.raise_errors()


# -----------------------------------------------------------------------------
# Sideband
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_sideband(dut):
    """Substitute values while training, then the partial one cycle later and
    the state word in the same cycle as a direct link."""
    env = PairEnv(dut, "sideband")
    env.sb_random = True
    await env.start()
    await env.wait_active()
    env.sb_crossed = {"a": [False, False], "b": [False, False]}
    env.cycle_hooks.append(never_backward)
    start_traffic(env, 1000, load=0.5)
    await env.cycles(500)
    await env.write("a", CTRL, 1)
    await wait_retrained(env)
    await env.drain(20000)
    # A's request leaves its lanes low while B still counts, so B counts
    # mismatches until its run trigger; A counts none
    await expect_register(env, "a", CNT_SB_MISMATCH, 0, "CNT_SB_MISMATCH")
    await env.check_error_counts("after a request on A", sideband=True)
    if env.links["ab"].counters.sb_mismatches == 0:
        env.error("case not reached: B's model counted no mismatch while A trained")
    if env.sb_checks < 1000:
        env.error("only %d sideband cycles checked" % env.sb_checks)
    env.raise_errors()


def never_backward(env, phase):
    """The nodes send odd state words and temperature maxima here, and the
    reset values are even. Once a node has seen a value from its peer, it
    never sees a reset value again."""
    if phase == "drive":
        for side in "ab":
            idle, temp, state = sb_fields(env.sb_drive[side])
            env.sb_drive[side] = sb_pack(idle, temp | 1, state | 1)
        return
    crossed = env.sb_crossed
    for link in env.links.values():
        _, temp, state = sb_fields(read_int(getattr(env.dut, link.sink + "_node_sb_o"), "node_sb_o"))
        seen = crossed[link.sink]
        if (seen[0] and temp == 0) or (seen[1] and state == RESET_STATE) or state == 0:
            env.error("%s: sideband state word %07x, temperature %03x, back to the reset value "
                      "(activity %s)" % (link.sink, state, temp, env.active_history[link.sink][-3:]))
        seen[0] = seen[0] or temp & 1 == 1
        seen[1] = seen[1] or state & 1 == 1


@cocotb.test()
async def test_sideband_stuck(dut):
    """A sideband lane sticks in mid-traffic: copies differ, the receiver
    substitutes and counts, and the retrain repairs the lane."""
    env = await started(dut, "sideband_stuck")
    await env.wait_active()
    start_traffic(env, 3000, load=0.5)
    # The old set's idle bit of the first copy stuck at 0 toward B, and the
    # top temperature bit of the second copy stuck at 0 toward A. B sends a
    # zero there, which the second copy carries inverted.
    idle_lane = physical(SB_FIRST_LSB + SB_W - 1)
    temp_lane = physical(SB_SECOND_LSB + 25 + 9)
    env.sb_drive["a"] = sb_pack(3, 0x155, 0x0ABCDEF)
    env.sb_drive["b"] = sb_pack(1, 0x0AA, 0x1234567)
    await env.cycles(100)
    start = read_int(env.links["ab"].signal("cycle"), "ab_cycle") + 10
    env.links["ab"].add_fault(0, idle_lane, STUCK0, start)
    env.links["ba"].add_fault(0, temp_lane, STUCK0, start)
    expected_ab = expected_map({idle_lane})
    expected_ba = expected_map({temp_lane})
    env.links["ab"].next_map = expected_ab
    env.links["ba"].next_map = expected_ba
    await wait_retrained(env)
    counts = [await env.read(side, CNT_SB_MISMATCH) for side in "ab"]
    await env.cycles(300)
    await env.drain(20000)
    await check_maps(env, expected_ab, expected_ba)
    for side, count in zip("ab", counts):
        if count < 32:
            env.error("%s CNT_SB_MISMATCH %d before the retrain" % (side, count))
        await expect_register(env, side, CNT_SB_MISMATCH, count, "CNT_SB_MISMATCH after the repair")
        retrains = await env.read(side, CNT_RETRAIN)
        if retrains < 1:
            env.error("%s CNT_RETRAIN %d" % (side, retrains))
    await env.check_error_counts("after a stuck sideband lane", sideband=True)
    env.raise_errors()


# -----------------------------------------------------------------------------
# Training time
# -----------------------------------------------------------------------------
# Training time without errors at the defaults, from the training section
# of the datasheet: out of reset and on requests on both halves in one
# cycle, and on a request on one half for that half and for its peer
TRAIN_CYCLES_RESET     = 1602
TRAIN_CYCLES_BOTH      = 1602
TRAIN_CYCLES_REQUESTER = 1862
TRAIN_CYCLES_PEER      = 1568
TRAIN_CYCLES_LIMIT     = 2000

# Request on half A alone, counted from the cycle in which it reaches A's
# link controller: A leaves active one cycle later, B leaves active after
# its run trigger, B and A become active again, and B counts the bad checks
# of cycles 2 to 35
ONE_SIDED_A_LEAVES = 1
ONE_SIDED_B_LEAVES = 36
ONE_SIDED_B_ACTIVE = 1603
ONE_SIDED_A_ACTIVE = 1862
ONE_SIDED_B_CRC    = 34


@cocotb.test()
async def test_train_cycles(dut):
    """Mismatches are collected and reported at the end, so that every case
    is measured."""
    env = await started(dut, "train_cycles")
    release = env.reset_release_cycle
    late = []

    async def expect_cycles(side, expected, what):
        value = await env.read(side, TRAIN_CYCLES)
        env.log.info("%s TRAIN_CYCLES %d %s, datasheet %d", side, value, what, expected)
        if value != expected or value > TRAIN_CYCLES_LIMIT:
            late.append("%s TRAIN_CYCLES %d %s, datasheet %d, limit %d" % (
                side, value, what, expected, TRAIN_CYCLES_LIMIT))

    await env.wait_active()
    for side in "ab":
        observed = env.activity_edges(side)[0] - release
        if observed != TRAIN_CYCLES_RESET:
            late.append("%s: active %d cycles after the first cycle out of reset, datasheet %d" % (
                side, observed, TRAIN_CYCLES_RESET))
        await expect_cycles(side, TRAIN_CYCLES_RESET, "out of reset")

    # Requests on both halves in one cycle
    await env.cycles(50)
    writes = [cocotb.start_soon(env.write(side, CTRL, 1)) for side in "ab"]
    for write in writes:
        await write
    await wait_retrained(env)
    await env.cycles(5)
    for side in "ab":
        await expect_cycles(side, TRAIN_CYCLES_BOTH, "on requests in one cycle")

    # Request on one half
    await env.cycles(50)
    crc_before = [await env.read(side, CNT_CRC_ERR) for side in "ab"]
    access = []

    def watch_access(env, phase):
        dut = env.dut
        if phase == "sample" and read_int(dut.a_apb_psel, "psel") and read_int(dut.a_apb_penable, "penable") \
                and read_int(dut.a_apb_pwrite, "pwrite") and read_int(dut.a_apb_paddr, "paddr") == CTRL:
            access.append(env.cycle)

    env.cycle_hooks.append(watch_access)
    await env.write("a", CTRL, 1)
    env.cycle_hooks.remove(watch_access)
    try:
        await wait_retrained(env)
    except TestFailure as failure:
        raise TestFailure("; ".join(late + [str(failure)])) from None
    await env.cycles(5)
    await expect_cycles("a", TRAIN_CYCLES_REQUESTER, "of the requester")
    await expect_cycles("b", TRAIN_CYCLES_PEER, "of the peer")

    # Cycles of the one-sided table, from the cycle after the access phase
    if len(access) != 1:
        raise TestFailure("access phase of the request not seen (%s)" % access)
    request = access[0] + 1
    seen = {"A leaves active": env.activity_edges("a", rising=False)[-1] - request,
            "B leaves active": env.activity_edges("b", rising=False)[-1] - request,
            "B active": env.activity_edges("b")[-1] - request,
            "A active": env.activity_edges("a")[-1] - request}
    wanted = {"A leaves active": ONE_SIDED_A_LEAVES, "B leaves active": ONE_SIDED_B_LEAVES,
              "B active": ONE_SIDED_B_ACTIVE, "A active": ONE_SIDED_A_ACTIVE}
    env.log.info("one-sided request: %s", seen)
    for event, cycle in seen.items():
        if cycle != wanted[event]:
            late.append("one-sided request: %s in cycle %d, datasheet %d" % (event, cycle, wanted[event]))
    crc_after = [await env.read(side, CNT_CRC_ERR) for side in "ab"]
    grown = [after - before for before, after in zip(crc_before, crc_after)]
    if grown != [0, ONE_SIDED_B_CRC]:
        late.append("one-sided request: CNT_CRC_ERR grew by %d at A and %d at B, datasheet 0 and %d" % (
            grown[0], grown[1], ONE_SIDED_B_CRC))
    env.errors.extend(late)
    await env.check_error_counts("after the three trainings")
    env.raise_errors()


# -----------------------------------------------------------------------------
# Counterexamples of the protocol models
# -----------------------------------------------------------------------------
class FrameLog:
    """Sendings of every flit number on one direction, and nak changes."""

    def __init__(self):
        self.sendings = {}
        self.order = []
        self.nak = None
        self.nak_changes = []

    def watch_flits(self, env, link, frame):
        if frame.has_flit():
            serial = serial_of(frame)
            self.sendings.setdefault(serial, []).append(env.cycle)
            self.order.append((env.cycle, serial))

    def watch_nak(self, env, link, frame):
        if self.nak is not None and frame.nak != self.nak:
            self.nak_changes.append(env.cycle)
        self.nak = frame.nak


def drop_sendings(counts):
    """Drops the first counts[serial] sendings of each flit number."""
    def plan(env, link, frame):
        if frame.has_flit():
            serial = serial_of(frame)
            if counts.get(serial, 0) > 0:
                counts[serial] -= 1
                return CRC_LANE
        return None
    return plan


async def fresh_link(env):
    await env.restart(bond=True)
    await env.wait_active()
    await env.cycles(20)


@cocotb.test()
async def test_cex_ack_and_nak(dut):
    """Flit 1 lost, and the frames toward A that carry its ack before B has
    toggled nak are lost too: the first good frame at A holds both."""
    env = await started(dut, "cex_ack_and_nak")
    await env.wait_active()
    await env.cycles(20)
    ab, ba = env.links["ab"], env.links["ba"]
    flits_log, nak_log = FrameLog(), FrameLog()
    state = {"ack1": None, "dropped": 0, "first_good": None}

    def hold_ack(env, link, frame):
        nak_log.watch_nak(env, link, frame)
        if state["ack1"] is None or state["first_good"] is not None or frame.ack != state["ack1"]:
            return None
        if not nak_log.nak_changes:
            state["dropped"] += 1
            return CRC_LANE
        state["first_good"] = (frame.ack, True)
        return None

    def watch(env, link, frame):
        flits_log.watch_flits(env, link, frame)
        if frame.has_flit() and serial_of(frame) == 1 and state["ack1"] is None:
            state["ack1"] = frame.seq

    ab.frame_watch = watch
    ab.corrupt_plan = drop_sendings({1: 1})
    ba.corrupt_plan = hold_ack
    start = env.cycle + 2
    ab.sender.schedule(start, 0)
    ab.sender.schedule(start + 1, 0)
    await env.drain(2000)
    if state["dropped"] == 0 or state["first_good"] != (state["ack1"], True):
        env.error("case not reached: %d frames with ack 1 dropped, first good frame %s" % (
            state["dropped"], state["first_good"]))
    if len(flits_log.sendings.get(0, [])) != 1 or len(flits_log.sendings.get(1, [])) != 2:
        env.error("flit 0 sent %d times and flit 1 %d times, expected 1 and 2" % (
            len(flits_log.sendings.get(0, [])), len(flits_log.sendings.get(1, []))))
    await expect_register(env, "a", CNT_REPLAY, 1, "CNT_REPLAY")
    env.raise_errors()


ACK_PASS_TIMEOUT = 8


@cocotb.test()
async def test_cex_ack_passes_send(dut):
    """Every frame toward A is lost until the time-out rewinds to flit 0, and
    ack 2 then arrives around the rewind: no freed entry is sent again and
    the next flit goes out in its arrival cycle."""
    env = await started(dut, "cex_ack_passes_send")
    calibration = None
    for offset in (None, -3, -2, -1, 0, 1):
        await fresh_link(env)
        # A short time-out, so that the rewind comes well before 32 lost
        # frames in a row start a retrain
        await env.write("a", REPLAY_TIMEOUT, ACK_PASS_TIMEOUT)
        ab, ba = env.links["ab"], env.links["ba"]
        log = FrameLog()
        state = {"resent": None, "good": None}
        sent_at = env.cycle + 2

        def watch(env, link, frame):
            log.watch_flits(env, link, frame)
            if frame.has_flit() and serial_of(frame) == 0 and len(log.sendings[0]) == 2:
                state["resent"] = env.cycle

        # The first run finds the cycle in which flit 0 is sent again after
        # the time-out; the others let frames toward A through from a cycle
        # around it
        def hold(env, link, frame, offset=offset):
            if state["good"] is not None:
                return None
            if offset is None:
                through = state["resent"] is not None
            else:
                through = env.cycle >= sent_at + calibration + offset
            if through:
                state["good"] = env.cycle
                return None
            return CRC_LANE

        ab.frame_watch = watch
        ba.corrupt_plan = hold
        ab.sender.schedule(sent_at, 0)
        ab.sender.schedule(sent_at + 1, 0)
        await env.wait_until(lambda: state["good"] is not None, 500, "frames toward A let through")
        if offset is None:
            calibration = state["resent"] - sent_at
        await env.cycles(20)
        late = [(cycle, serial) for cycle, serial in log.order
                if cycle >= state["good"] + 2 and serial in (0, 1)]
        if late:
            env.error("offset %s: freed flits sent again at %s" % (offset, late))
        # The rewind falls in the cycle before flit 0 is sent again. An ack
        # taken in that cycle or earlier cancels the time-out (offsets -2 and
        # -3), and one taken later finds the rewind done.
        if offset is None or offset >= -1:
            if state["resent"] is None:
                env.error("offset %s: flit 0 was not sent again after the time-out" % offset)
        elif state["resent"] is not None:
            env.error("offset %s: flit 0 sent again although its ack came by the time-out" % offset)
        ab.scoreboard.set_exact(env.cycle + 1)
        ab.sender.schedule(env.cycle + 3, 0)
        await env.drain(2000)
        ab.frame_watch = None
        ba.corrupt_plan = None
    env.raise_errors()


@cocotb.test()
async def test_cex_flit_during_rewind(dut):
    """Flit 0 lost, and flit 1 arriving around the cycle in which A takes
    the nak: flit 0 goes next, then flit 1, with no time-out."""
    env = await started(dut, "cex_flit_during_rewind")
    calibration = None
    for offset in (None, -2, -1, 0, 1, 2, 3):
        await fresh_link(env)
        ab, ba = env.links["ab"], env.links["ba"]
        flits_log, nak_log = FrameLog(), FrameLog()
        ab.frame_watch = flits_log.watch_flits
        ba.frame_watch = nak_log.watch_nak
        ab.corrupt_plan = drop_sendings({0: 1})
        sent_at = env.cycle + 2
        ab.sender.schedule(sent_at, 0)
        if offset is not None:
            ab.sender.schedule(sent_at + calibration + offset, 1)
        await env.wait_until(lambda: nak_log.nak_changes, 200, "B's nak")
        taken = nak_log.nak_changes[0] + 1
        if offset is None:
            calibration = taken - sent_at
        elif taken - sent_at != calibration:
            env.error("offset %d: nak taken %d cycles after flit 0, calibration %d" % (
                offset, taken - sent_at, calibration))
        await env.drain(2000)
        after = [serial for cycle, serial in flits_log.order if cycle > taken]
        wanted = [0] if offset is None else [0, 1]
        if after[:len(wanted)] != wanted:
            env.error("offset %s: flits sent after the nak %s, expected %s first" % (offset, after, wanted))
        last = max(ab.scoreboard.delivered_cycle)
        if last > taken + 12:
            env.error("offset %s: last flit delivered %d cycles after the nak" % (offset, last - taken))
        await expect_register(env, "a", CNT_REPLAY, 1, "CNT_REPLAY (offset %s)" % offset)
        ab.frame_watch = ba.frame_watch = ab.corrupt_plan = None
    env.raise_errors()


@cocotb.test()
async def test_cex_replay_lost_again(dut):
    """Flit 0 lost twice: one nak toggle only, and the time-out recovers it."""
    env = await started(dut, "cex_replay_lost_again")
    await env.wait_active()
    await env.cycles(20)
    ab, ba = env.links["ab"], env.links["ba"]
    flits_log, nak_log = FrameLog(), FrameLog()
    ab.frame_watch = flits_log.watch_flits
    ba.frame_watch = nak_log.watch_nak
    ab.corrupt_plan = drop_sendings({0: 2})
    ab.sender.schedule(env.cycle + 2, 0)
    await env.drain(2000)
    sendings = flits_log.sendings.get(0, [])
    if len(sendings) != 3:
        env.error("flit 0 sent %d times, expected 3" % len(sendings))
    else:
        gap = sendings[2] - sendings[1]
        if not REPLAY_TIMEOUT_DEFAULT - 2 <= gap <= REPLAY_TIMEOUT_DEFAULT + 4:
            env.error("time-out replay %d cycles after the nak replay, REPLAY_TIMEOUT %d" % (
                gap, REPLAY_TIMEOUT_DEFAULT))
    if len(nak_log.nak_changes) != 1:
        env.error("B toggled nak %d times for one gap" % len(nak_log.nak_changes))
    await expect_register(env, "a", CNT_REPLAY, 2, "CNT_REPLAY")
    env.raise_errors()


@cocotb.test()
async def test_cex_lost_credit_frame(dut):
    """The frame that carries a returned credit is lost: the next frame
    carries it, one cycle later."""
    env = await started(dut, "cex_lost_credit_frame")
    await env.wait_active()
    await env.cycles(20)
    ab, ba = env.links["ab"], env.links["ba"]
    for vc, lost in ((0, 1), (1, 1), (2, 2), (3, 1)):
        ab.receiver.hold = True
        ab.sender.schedule(env.cycle + 2, vc)
        await env.wait_until(lambda: ab.receiver.pending, 100, "flit delivered")
        returned = env.cycle + 5
        ab.receiver.schedule_all(returned)
        ab.receiver.hold = False
        window = (returned, returned + lost)
        ba.corrupt_blind = lambda env, link, window=window: CRC_LANE if window[0] <= env.cycle < window[1] else None
        await env.wait_until(lambda: ab.scoreboard.credits_pending() == 0 and not ab.receiver.pending,
                             100, "credit home")
        ba.corrupt_blind = None
        latency = ab.scoreboard.credit_latency[-1]
        if latency != 2 + lost:
            env.error("VC %d: credit took %d cycles with %d frames lost, expected %d" % (
                vc, latency, lost, 2 + lost))
        await env.cycles(10)

    # Four credits of different VCs in one good frame leave one per cycle,
    # round robin from the VC after the last one passed (VC 3 above)
    ab.receiver.hold = True
    for index, vc in enumerate((2, 0, 3, 1)):
        ab.sender.schedule(env.cycle + 2 + index, vc)
    await env.wait_until(lambda: len(ab.receiver.pending) == 4, 100, "four flits delivered")
    returned = env.cycle + 5
    ab.receiver.schedule_all(returned)
    ab.receiver.hold = False
    ba.corrupt_blind = lambda env, link: CRC_LANE if returned <= env.cycle < returned + 4 else None
    await env.wait_until(lambda: ab.scoreboard.credits_pending() == 0 and not ab.receiver.pending,
                         100, "credits home")
    ba.corrupt_blind = None
    arrivals = ab.scoreboard.credit_arrivals[-4:]
    expected = [(returned + 6 + index, vc) for index, vc in enumerate((0, 1, 2, 3))]
    if arrivals != expected:
        env.error("credits of one frame arrived as %s, expected %s" % (arrivals, expected))
    await env.drain(2000)


@cocotb.test()
async def test_cex_credit_at_retrain(dut):
    """Credits returned around the cycle in which a training begins reach
    node A after the training, once each."""
    env = await started(dut, "cex_credit_at_retrain")
    await env.wait_active()
    ab = env.links["ab"]
    calibration = None
    for offset in (None, -2, -1, 0, 1, 2):
        await env.cycles(50)
        ab.receiver.hold = True
        for vc in (0, 1, 2):
            ab.sender.force(vc)
        await env.wait_until(lambda: len(ab.receiver.pending) == 3, 200, "three flits delivered")
        request = env.cycle
        if offset is not None:
            ab.receiver.schedule_all(request + calibration + offset)
            ab.receiver.hold = False
        await env.write("b", CTRL, 1)
        await env.wait_until(lambda: not env.active["b"], 200, "B in training")
        if offset is None:
            calibration = env.activity_edges("b", rising=False)[-1] - request
            ab.receiver.hold = False
        await env.wait_active()
        await env.drain(4000)
    env.raise_errors()


MGMT_CORRUPT_DWELL = 300


@cocotb.test()
async def test_cex_bad_management_copy(dut):
    """Single management lanes corrupted in every step of three trainings.
    Copies that fail their check must change nothing."""
    env = await started(dut, "cex_bad_management_copy")
    await env.wait_active()

    # One lane at a time, each for longer than a long copy, so that at least
    # two lanes carry every copy whole. Each lane's copy is checked from that
    # lane's bits alone, so a faster rotation would corrupt every long copy
    # on every lane.
    def one_lane(env, link):
        lane = PHYS_LANES + (env.cycle // MGMT_CORRUPT_DWELL) % 4
        return lane if env.rng.random() < 0.5 else None

    faults_ab = [(GROUP_PHYS * 3 + 8, STUCK1)]
    faults_ba = [(GROUP_PHYS * 10 + 2, STUCK0), (GROUP_PHYS * 10 + 3, STUCK1)]

    def inject(env):
        for name, faults in (("ab", faults_ab), ("ba", faults_ba)):
            for slot, (lane, kind) in enumerate(faults):
                env.links[name].add_fault(slot, lane, kind, 0)
            env.links[name].corrupt_blind = one_lane

    await env.restart(bond=True, before_release=inject)
    expected_ab = expected_map(failed_lanes(faults_ab))
    expected_ba = expected_map(failed_lanes(faults_ba))
    env.links["ab"].tx_map = expected_ab
    env.links["ba"].tx_map = expected_ba
    await env.wait_active()
    start_traffic(env, 2000, load=0.6)
    for _ in range(2):
        await env.cycles(200)
        writes = [cocotb.start_soon(env.write(side, CTRL, 1)) for side in "ab"]
        for write in writes:
            await write
        await wait_retrained(env)
    await env.drain(20000)
    await check_maps(env, expected_ab, expected_ba)
    for side in "ab":
        await expect_register(env, side, CNT_TRAIN_FAIL, 0, "CNT_TRAIN_FAIL")


class MgmtForger:
    """Drives forged copies with a bad CRC-16 on one management lane, each
    claiming a newer attempt, and follows the real stream on lane 0 to learn
    the attempt numbers. Kinds rotate over ACTIVE, READY and MAP with
    another map, and TRAIN."""

    KINDS = (MSG_ACTIVE, MSG_READY, MSG_MAP, MSG_TRAIN)

    def __init__(self, lane, other_map):
        self.lane = lane
        self.other_map = other_map
        self.bits = []
        self.history = 0
        self.attempt = 0
        self.good = []
        self.forged = 0

    def step(self, env, link):
        sent = read_int(link.signal("tx_mgmt"), link.name + "_tx_mgmt")
        self.history = ((self.history << 1) | (sent & 1)) & ((1 << LONG_MSG_W) - 1)
        for length in (SHORT_MSG_W, LONG_MSG_W):
            message = decode_message(self.history & ((1 << length) - 1), length)
            if message is not None:
                self.good.append((env.cycle, message[0], message[1]))
                self.attempt = message[1]
        if not self.bits:
            kind = self.KINDS[self.forged % len(self.KINDS)]
            word, length = encode_message(kind, (self.attempt + 1) % 16, self.other_map, crc_error=1)
            self.bits = [(word >> index) & 1 for index in reversed(range(length))]
            self.forged += 1
        wanted = self.bits.pop(0)
        if wanted != (sent >> self.lane) & 1:
            return PHYS_LANES + self.lane
        return None


@cocotb.test()
async def test_cex_forged_management_copy(dut):
    """Copies that fail their CRC-16 but claim a newer attempt, ACTIVE or
    READY with another map, on one management lane through three trainings:
    the halves must ignore them."""
    env = await started(dut, "cex_forged_management_copy")
    await env.wait_active()
    other = empty_map()
    other[4] = [7, 9]
    forgers = {"ab": MgmtForger(1, other), "ba": MgmtForger(2, other)}
    faults_ab = [(GROUP_PHYS * 3 + 8, STUCK1)]
    faults_ba = [(GROUP_PHYS * 10 + 2, STUCK0)]

    def inject(env):
        for name, faults in (("ab", faults_ab), ("ba", faults_ba)):
            for slot, (lane, kind) in enumerate(faults):
                env.links[name].add_fault(slot, lane, kind, 0)
            env.links[name].corrupt_blind = forgers[name].step

    await env.restart(bond=True, before_release=inject)
    expected_ab = expected_map(failed_lanes(faults_ab))
    expected_ba = expected_map(failed_lanes(faults_ba))
    env.links["ab"].tx_map = expected_ab
    env.links["ba"].tx_map = expected_ba
    await env.wait_active()
    await check_maps(env, expected_ab, expected_ba)
    start_traffic(env, 2000, load=0.6)
    for _ in range(2):
        await env.cycles(200)
        writes = [cocotb.start_soon(env.write(side, CTRL, 1)) for side in "ab"]
        for write in writes:
            await write
        await wait_retrained(env)
        await check_maps(env, expected_ab, expected_ba)
    await env.drain(20000)
    for name, forger in forgers.items():
        kinds = sorted({kind for _, kind, _ in forger.good})
        env.log.info("%s: %d forged copies, real kinds seen on lane 0: %s", name, forger.forged, kinds)
        if not forger.good or forger.forged < 20:
            env.error("%s: case not reached, %d real messages decoded, %d forged" % (
                name, len(forger.good), forger.forged))
    for side in "ab":
        await expect_register(env, side, CNT_TRAIN_FAIL, 0, "CNT_TRAIN_FAIL with forged copies")
    env.raise_errors()


@cocotb.test()
async def test_cex_ready_lost(dut):
    """Every management lane toward A bad for a window around the ready
    step: the link comes up with matching maps or goes down on both
    halves."""
    env = await started(dut, "cex_ready_lost")
    await env.wait_active()
    first_training = env.activity_edges("a")[0] - env.reset_release_cycle
    faults_ab = [(GROUP_PHYS * 5 + 1, STUCK0)]
    for offset in (-120, -60, -30, -10, 0, 10, 30):
        def inject(env):
            for slot, (lane, kind) in enumerate(faults_ab):
                env.links["ab"].add_fault(slot, lane, kind, 0)

        await env.restart(bond=True, before_release=inject)
        ba = env.links["ba"]
        start = read_int(ba.signal("cycle"), "ba_cycle") + first_training + offset - 100
        for lane in range(4):
            ba.add_fault(4 + lane, PHYS_LANES + lane, STUCK0, start)
        await env.cycles(first_training + offset)
        for lane in range(4):
            ba.clear_fault(4 + lane)
        for _ in range(100):
            if env.both_active():
                break
            down = [(await env.read(side, STATUS)) & STATUS_DOWN for side in "ab"]
            if all(down):
                break
            if any(down) and not all(down):
                await env.cycles(2000)
                down = [(await env.read(side, STATUS)) & STATUS_DOWN for side in "ab"]
                if not all(down):
                    env.error("offset %d: one half down, the other not" % offset)
                break
            await env.cycles(500)
        else:
            env.error("offset %d: link neither active nor down after 50,000 cycles; %s" % (
                offset, await env.diagnose()))
        if env.both_active():
            await check_maps(env, expected_map(failed_lanes(faults_ab)), empty_map())
        env.raise_errors()


@cocotb.test()
async def test_cex_down_one_side(dut):
    """One half uses up its retries while its peer still trains: both go
    down and both raise the interrupt."""
    env = await started(dut, "cex_down_one_side")
    for name, receiver in (("ba", "a"), ("ab", "b")):
        await fresh_link(env)
        await env.write(receiver, TRAIN_RETRIES, 0)
        await env.write("b" if receiver == "a" else "a", TRAIN_RETRIES, 3)
        await enable_irqs(env, IRQ_LINK_DOWN)
        start_traffic(env, 100000, load=0.5)
        start = read_int(env.links[name].signal("cycle"), name + "_cycle") + 10
        for slot, position in enumerate((6, 7, 8)):
            env.links[name].add_fault(slot, GROUP_PHYS * 9 + position, STUCK0, start)
        await wait_down(env, 60000)
    env.raise_errors()



# Step time-out in use with STEP_TIMEOUT written zero: TRAIN_LEN + 120
STEP_TIMEOUT_CLAMPED = 1024 + 120


@cocotb.test()
async def test_cex_frames_never_good(dut):
    """Every frame toward A fails its check. A fails a step one step
    time-out after each activation, B retrains on its run of 32, and when A
    has no retries left it goes down and announces B's new attempt, on
    which B goes down without a failed step of its own."""
    env = await started(dut, "cex_frames_never_good")
    await env.wait_active()
    await enable_irqs(env, IRQ_LINK_DOWN)
    for side in "ab":
        await env.write(side, STEP_TIMEOUT, 0)

    # Frames toward A are corrupted only while B sends them, so that A's
    # lane test finds no failed lane
    env.links["ba"].corrupt_blind = lambda env, link: CRC_LANE if env.active["b"] else None
    requested = env.cycle
    writes = [cocotb.start_soon(env.write(side, CTRL, 1)) for side in "ab"]
    for write in writes:
        await write
    await wait_down(env, 5 * (TRAIN_CYCLES_RESET + STEP_TIMEOUT_CLAMPED) + 4000)

    rises = [cycle for cycle in env.activity_edges("a") if cycle > requested]
    falls = [cycle for cycle in env.activity_edges("a", rising=False) if cycle > requested]
    spans = [fall - rise for rise, fall in zip(rises, falls[1:])]
    env.log.info("A active for %s cycles", spans)
    if len(rises) != 4 or spans != [STEP_TIMEOUT_CLAMPED] * 4:
        env.error("A active %d times for %s cycles, expected 4 times for %d" % (
            len(rises), spans, STEP_TIMEOUT_CLAMPED))
    await expect_register(env, "a", CNT_TRAIN_FAIL, 4, "CNT_TRAIN_FAIL (TRAIN_RETRIES + 1)")
    await expect_register(env, "b", CNT_TRAIN_FAIL, 0, "CNT_TRAIN_FAIL of the peer")
    # The request, then one run trigger after each of A's failed steps
    await expect_register(env, "b", CNT_RETRAIN, 1 + 4, "CNT_RETRAIN of the peer")
    await env.check_error_counts("with every frame toward A bad")
    env.raise_errors()


@cocotb.test()
async def test_counter_sat(dut):
    """COUNTER_SAT is set by an event that takes a counter to 0xFFFF, never
    by a write of 0xFFFF or by events at 0xFFFF after it was cleared, and
    irq_o follows the bit."""
    env = await started(dut, "counter_sat")
    await env.wait_active()
    await env.cycles(20)
    ba = env.links["ba"]
    await env.write("a", IRQ_ENABLE, IRQ_COUNTER_SAT)

    async def corrupt_one():
        cycle = env.cycle + 2
        ba.corrupt_blind = lambda env, link: CRC_LANE if env.cycle == cycle else None
        await env.cycles(6)
        ba.corrupt_blind = None

    async def expect_sat(expected, what):
        status = await env.read("a", IRQ_STATUS)
        irq = read_int(dut.a_irq_o, "a_irq_o")
        if bool(status & IRQ_COUNTER_SAT) != expected or irq != int(expected):
            env.error("COUNTER_SAT %d and irq_o %d %s, expected %d" % (
                bool(status & IRQ_COUNTER_SAT), irq, what, expected))

    await env.write("a", CNT_CRC_ERR, 0xFFFF)
    await env.cycles(4)
    await expect_sat(False, "after a write of 0xFFFF")

    await env.write("a", CNT_CRC_ERR, 0xFFFE)
    await corrupt_one()
    await expect_register(env, "a", CNT_CRC_ERR, 0xFFFF, "CNT_CRC_ERR after one bad frame from 0xFFFE")
    await expect_sat(True, "after an event took CNT_CRC_ERR to 0xFFFF")

    await env.write("a", IRQ_STATUS, IRQ_COUNTER_SAT)
    await env.cycles(2)
    await expect_sat(False, "after the clearing write")
    await corrupt_one()
    await expect_register(env, "a", CNT_CRC_ERR, 0xFFFF, "CNT_CRC_ERR saturated")
    await expect_sat(False, "after an event at 0xFFFF")
    env.raise_errors()

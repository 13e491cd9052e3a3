# =============================================================================
# top_regs.py : simultaneous register events and counter saturation
# =============================================================================

import logging
from typing import List, Optional

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge, Timer

from mesh_env import CLOCK_NS, RunConfig, TestFailure
from sw_model.regulation import Regulation, StateWord, check_word_change, reset_word
from sw_model.routing import NUM_DIRS, WEST, pack_coord
from top_ni import (
    IRQ_DEST, IRQ_LONG, IRQ_RUNT, REG_CTRL_STATUS, REG_ERR_DEST, REG_ERR_LONG, REG_ERR_RUNT,
    REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_SAMPLE_PERIOD, REG_THRESH,
)

ROOT = 0
COUNTER_MAX = 0xFFFF
IRQ_DRAIN_STALL = 1 << 4
STATUS_STALL = 1 << 8
RESET_PERIOD = 1024


# -----------------------------------------------------------------------------
# Cycle-exact access to one node's ports
# -----------------------------------------------------------------------------
class Ports:
    """AXI slave and APB of one node, driven without cocotbext so that each
    transfer lands in a chosen cycle."""

    def __init__(self, scope, prefix: str = ""):
        self.scope = scope
        self.prefix = prefix

    def __getattr__(self, name):
        return getattr(self.scope, self.prefix + name)


class Bench:
    """Lean mesh bench: cycle labels come from the testbench's mon_cycle,
    read right after an edge, so label n is the cycle that edge ended."""

    def __init__(self, dut):
        self.dut = dut
        self.cfg = RunConfig()
        self.mesh = self.cfg.mesh
        self.mz = self.mesh[2]
        self.num_nodes = self.cfg.num_nodes
        self.log = logging.getLogger("cocotb.top_regs")
        self.failures: List[str] = []
        self.label = 0
        self.word: Optional[StateWord] = None
        self.changes: List[tuple] = []
        self.in_reset = True

    def node(self, k: int) -> Ports:
        return Ports(self.dut.g_tb[k])

    async def start(self, watch: bool = True) -> None:
        dut = self.dut
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        dut.rst_ni.value = 0
        for k in range(self.num_nodes):
            node = dut.g_tb[k]
            for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot",
                         "temp_code", "s_axis_tvalid", "s_axis_tdata", "s_axis_tlast",
                         "s_axis_tdest", "s_axis_tuser"):
                getattr(node, name).value = 0
            node.m_axis_tready.value = 1
        if watch:
            cocotb.start_soon(self._watch())
        for _ in range(4):
            await RisingEdge(dut.clk_i)
        await self.release()

    async def release(self) -> None:
        await Timer(1, unit="ns")
        self.dut.rst_ni.value = 1
        # The mesh leaves reset on the second edge after rst_ni rises
        await RisingEdge(self.dut.clk_i)
        await RisingEdge(self.dut.clk_i)
        self.word = None
        self.in_reset = False

    async def reset(self) -> None:
        self.in_reset = True
        await Timer(1, unit="ns")
        self.dut.rst_ni.value = 0
        for _ in range(3):
            await RisingEdge(self.dut.clk_i)
        self.changes = []
        await self.release()

    async def _watch(self) -> None:
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            label = dut.mon_cycle.value
            if not label.is_resolvable:
                continue
            self.label = int(label)
            if self.in_reset:
                continue
            word = StateWord.unpack(int(dut.mon_ctrl_state.value))
            if self.word is not None and word != self.word:
                self.changes.append((self.label, self.word, word))
                for problem in check_word_change(self.word, word, self.mz):
                    self.fail("cycle %d: state word %s -> %s: %s"
                              % (self.label, self.word, word, problem))
            self.word = word

    def fail(self, message: str) -> None:
        self.log.error(message)
        self.failures.append(message)

    def finish(self) -> None:
        if self.failures:
            raise TestFailure("%d problems, first: %s"
                              % (len(self.failures), "; ".join(self.failures[:3])))

    # -------------------------------------------------------------------------
    # Timing
    # -------------------------------------------------------------------------
    async def until(self, label: int) -> None:
        """Returns right after the edge that ends cycle label."""
        if self.label >= label:
            raise TestFailure("cycle %d already passed, now %d" % (label, self.label))
        while self.label < label:
            await RisingEdge(self.dut.clk_i)
            await Timer(1, unit="ps")

    async def apb_at(self, k: int, access: int, address: int, write: bool = False,
                     value: int = 0) -> tuple:
        """APB transfer whose access phase is cycle access."""
        port = self.node(k)
        await self.until(access - 2)
        port.psel.value = 1
        port.penable.value = 0
        port.pwrite.value = int(write)
        port.paddr.value = address
        port.pwdata.value = value
        port.pstrb.value = 0xF
        await self.until(access - 1)
        port.penable.value = 1
        await RisingEdge(self.dut.clk_i)
        data = int(port.prdata.value) if port.prdata.value.is_resolvable else None
        error = int(port.pslverr.value)
        ready = int(port.pready.value)
        await Timer(1, unit="ps")
        port.psel.value = 0
        port.penable.value = 0
        if self.label != access:
            self.fail("APB access phase ended in cycle %d, not %d" % (self.label, access))
        if not ready:
            self.fail("node %d: PREADY low in the access phase at cycle %d" % (k, access))
        return data, error

    async def apb(self, k: int, address: int, write: bool = False, value: int = 0) -> int:
        data, error = await self.apb_at(k, self.label + 3, address, write, value)
        if error:
            self.fail("node %d: PSLVERR on 0x%03x" % (k, address))
        return data

    def temps(self, code: int) -> None:
        for k in range(self.num_nodes):
            self.dut.g_tb[k].temp_code.value = code

    def flips_between(self, first: int, last: int) -> List[tuple]:
        return [c for c in self.changes
                if first <= c[0] <= last and c[1].epoch != c[2].epoch]


# -----------------------------------------------------------------------------
# W1C of a status bit and a new event of that bit
# -----------------------------------------------------------------------------
async def runt_at(bench: Bench, k: int, label: int) -> None:
    """One runt offered in cycle label only; TREADY must be high there."""
    port = bench.node(k)
    await bench.until(label - 1)
    port.s_axis_tvalid.value = 1
    port.s_axis_tlast.value = 1
    port.s_axis_tdest.value = 0
    await RisingEdge(bench.dut.clk_i)
    if int(port.s_axis_tready.value) != 1:
        bench.fail("node %d: runt offered in cycle %d not accepted" % (k, label))
    await Timer(1, unit="ps")
    port.s_axis_tvalid.value = 0
    port.s_axis_tlast.value = 0


async def w1c_and_event(bench: Bench, k: int) -> None:
    # Cycle in which a runt's status bit is set, from reads swept over the
    # cycles after the runt: a read returns the value of its setup cycle
    seen = []
    for offset in range(1, 8):
        await bench.apb(k, REG_IRQ_STATUS, True, IRQ_RUNT)
        accept = bench.label + 4
        runt = cocotb.start_soon(runt_at(bench, k, accept))
        data, _ = await bench.apb_at(k, accept + offset + 1, REG_IRQ_STATUS)
        await runt
        seen.append((offset, data & IRQ_RUNT))
    set_offsets = [offset for offset, bit in seen if bit]
    if not set_offsets or any(not bit for offset, bit in seen if offset > set_offsets[0]):
        bench.fail("RUNT status after a runt, by setup-cycle offset: %s" % seen)
        return
    event = set_offsets[0] - 1
    bench.log.info("RUNT status is set at the end of cycle accept+%d", event)

    # W1C swept around the event cycle; the bit must stay set when the two
    # meet, and be clear only when the W1C comes later
    outcomes = []
    for delta in range(-2, 3):
        await bench.apb(k, REG_IRQ_STATUS, True, IRQ_RUNT)
        accept = bench.label + 6
        runt = cocotb.start_soon(runt_at(bench, k, accept))
        await bench.apb_at(k, accept + event + delta, REG_IRQ_STATUS, True, IRQ_RUNT)
        await runt
        status = await bench.apb(k, REG_IRQ_STATUS)
        expected = IRQ_RUNT if delta <= 0 else 0
        outcomes.append((delta, status & IRQ_RUNT))
        if status & IRQ_RUNT != expected:
            bench.fail("W1C of RUNT %+d cycles from the event: status bit %d, expected %d"
                       % (delta, status & IRQ_RUNT, expected))
    bench.log.info("W1C sweep, offset from the event and RUNT bit after: %s", outcomes)
    await bench.apb(k, REG_IRQ_STATUS, True, 0x1F)


# -----------------------------------------------------------------------------
# Sample timing
# -----------------------------------------------------------------------------
def run_model(mz: int, t_l: int, t_s: int, events: dict) -> tuple:
    """Runs the controller model over the cycles of events, a map from
    cycle to the keyword arguments of Regulation.cycle."""
    model = Regulation(mz, t_l, t_s)
    results = {}
    for cycle in range(min(events), max(events) + 2):
        results[cycle] = model.cycle(**events.get(cycle, {}))
    return model, results


async def wait_flip(bench: Bench, limit: int, what: str) -> int:
    """Label of the first cycle showing a new epoch; the sample or
    application that caused it was in the cycle before."""
    start = bench.label
    count = len(bench.changes)
    while bench.label < start + limit:
        await RisingEdge(bench.dut.clk_i)
        await Timer(1, unit="ps")
        for label, old, new in bench.changes[count:]:
            if old.epoch != new.epoch:
                return label
    raise TestFailure("watchdog: %s not seen within %d cycles" % (what, limit))


async def first_sample(bench: Bench, hot: int) -> int:
    """Cycle of the first sample after reset, seen by a hot sample."""
    await bench.reset()
    await bench.apb(ROOT, REG_THRESH, True, 200 | 100 << 16)
    bench.temps(hot)
    flip = await wait_flip(bench, RESET_PERIOD + 64, "first sample")
    return flip - 1


# -----------------------------------------------------------------------------
# THRESH write and a sample
# -----------------------------------------------------------------------------
async def thresh_and_sample(bench: Bench, sample: int) -> None:
    """The sample in the cycle of a THRESH write uses the old thresholds,
    checked both ways: a write that makes the sample hot and one that makes
    it quiet."""
    cases = [
        ("to hot", 0x3FF, 200 | 100 << 16, 300),
        ("to quiet", 200 | 100 << 16, 0x3FF, 300),
    ]
    for name, old, new, code in cases:
        outcomes = []
        for delta in range(-2, 3):
            await bench.reset()
            bench.temps(code)
            if old != 0x3FF:
                await bench.apb(ROOT, REG_THRESH, True, old)
            _, error = await bench.apb_at(ROOT, sample + delta, REG_THRESH, True, new)
            await bench.until(sample + 6)
            flipped = bool(bench.flips_between(sample + 1, sample + 1))
            uses = new if delta < 0 else old
            expected = (code > (uses & 0x3FF))
            outcomes.append((delta, flipped))
            if error or flipped != expected:
                bench.fail("THRESH %s written %+d cycles from the sample: flip %s, expected %s"
                           % (name, delta, flipped, expected))
        bench.log.info("THRESH %s sweep, offset and flip at the sample: %s", name, outcomes)


# -----------------------------------------------------------------------------
# SAMPLE_PERIOD write
# -----------------------------------------------------------------------------
async def toggle_on_flip(bench: Bench, hot: int, cool: int, stop: dict) -> None:
    """Every sample is made visible: the temperature alternates after each
    flip, so that every sample moves the routing state."""
    count = len(bench.changes)
    code = hot
    while not stop["now"]:
        await RisingEdge(bench.dut.clk_i)
        await Timer(1, unit="ps")
        fresh = bench.changes[count:]
        count = len(bench.changes)
        if any(old.epoch != new.epoch for _, old, new in fresh):
            code = cool if code == hot else hot
            bench.temps(code)


async def period_write(bench: Bench, sample: int) -> None:
    first_period, second_period = 100, 60
    outcomes = []
    for delta in range(-2, 3):
        await bench.reset()
        await bench.apb(ROOT, REG_THRESH, True, 400 | 200 << 16)
        await bench.apb(ROOT, REG_SAMPLE_PERIOD, True, first_period)
        bench.temps(600)
        stop = {"now": False}
        toggler = cocotb.start_soon(toggle_on_flip(bench, 600, 100, stop))
        second = sample + first_period
        _, error = await bench.apb_at(ROOT, second + delta, REG_SAMPLE_PERIOD, True,
                                      second_period)
        await bench.until(second + first_period + second_period + 4)
        stop["now"] = True
        await toggler
        samples = [label - 1 for label, old, new in bench.changes if old.epoch != new.epoch]
        if delta < 0:
            expected = [sample, second, second + second_period]
        else:
            expected = [sample, second, second + first_period]
        outcomes.append((delta, [s - sample for s in samples]))
        if error or samples[:3] != expected:
            bench.fail("SAMPLE_PERIOD written %+d cycles from a sample: samples at %s, "
                       "expected %s" % (delta, [s - sample for s in samples],
                                        [s - sample for s in expected]))
    bench.log.info("SAMPLE_PERIOD sweep, offset and sample cycles after the first: %s",
                   outcomes)


# -----------------------------------------------------------------------------
# A sample and drain confirmation
# -----------------------------------------------------------------------------
async def sample_and_confirm(bench: Bench, sample: int) -> None:
    """The second sample is placed around the cycle in which the drain of
    the first change is confirmed; at or before it the change counts as
    unconfirmed, so a hot sample stalls."""
    hot = 600

    # Drain confirmation of an idle network after the first sample
    await bench.reset()
    await bench.apb(ROOT, REG_THRESH, True, 400 | 200 << 16)
    bench.temps(hot)
    await bench.until(sample + 60)
    confirm = None
    for label, old, new in bench.changes:
        if new.drained and not old.drained:
            confirm = label - 1
            break
    if confirm is None:
        bench.fail("drain of the first change not confirmed")
        return
    latency = confirm - sample
    bench.log.info("drain confirmed %d cycles after the sample", latency)

    outcomes = []
    for delta in range(-2, 3):
        await bench.reset()
        await bench.apb(ROOT, REG_THRESH, True, 400 | 200 << 16)
        await bench.apb(ROOT, REG_SAMPLE_PERIOD, True, latency + delta)
        await bench.apb(ROOT, REG_IRQ_STATUS, True, 0x1F)
        bench.temps(hot)
        second = sample + latency + delta
        await bench.until(second + 4)
        confirmed = [label - 1 for label, old, new in bench.changes
                     if new.drained and not old.drained]
        flips = bench.flips_between(second + 1, second + 1)
        word = bench.word
        stalled = word.throttle == 1 and not flips
        events = {sample: {"sample": hot}, confirm: {"confirm": True}}
        events.setdefault(second, {})["sample"] = hot
        _, results = run_model(bench.mz, 400, 200, events)
        expected_stall = results[second].drain_stall
        outcomes.append((delta, "stall" if stalled else "change" if flips else "none"))
        if confirmed[:1] != [confirm]:
            bench.fail("drain confirmed in cycle %s, %d expected from the calibration"
                       % (confirmed[:1], confirm))
        if stalled != expected_stall or (not expected_stall and not flips):
            bench.fail("sample %+d cycles from drain confirmation: %s, expected %s"
                       % (delta, outcomes[-1][1], "stall" if expected_stall else "change"))
        if expected_stall:
            irq = await bench.apb(ROOT, REG_IRQ_STATUS)
            status = await bench.apb(ROOT, REG_CTRL_STATUS)
            if not irq & IRQ_DRAIN_STALL or not status & STATUS_STALL:
                bench.fail("stall %+d cycles from confirmation without DRAIN_STALL: IRQ_STATUS "
                           "0x%02x CTRL_STATUS 0x%08x" % (delta, irq, status))
    bench.log.info("Sample around drain confirmation, offset and outcome: %s", outcomes)


# -----------------------------------------------------------------------------
# A sample and the application of a held change
# -----------------------------------------------------------------------------
async def paused_packet(bench: Bench, k: int, dst: int, first_label: int,
                        resume_label: int) -> None:
    """Four-beat packet: two beats from first_label, the rest from
    resume_label, so that its epoch's drain waits for the tail."""
    port = bench.node(k)
    mx, my, _ = bench.mesh
    coord = (dst % mx, dst // mx % my, dst // (mx * my))
    await bench.until(first_label - 1)
    port.s_axis_tdest.value = pack_coord(coord)
    port.s_axis_tuser.value = 0
    beat = 0
    for label, last in ((first_label, 0), (first_label + 1, 0), (resume_label, 0),
                        (resume_label + 1, 1)):
        if bench.label < label - 1:
            port.s_axis_tvalid.value = 0
            await bench.until(label - 1)
        port.s_axis_tvalid.value = 1
        port.s_axis_tlast.value = last
        port.s_axis_tdata.value = beat
        await RisingEdge(bench.dut.clk_i)
        if int(port.s_axis_tready.value) != 1:
            bench.fail("beat %d of the paused packet not accepted in cycle %d" % (beat, label))
        await Timer(1, unit="ps")
        beat += 1
    port.s_axis_tvalid.value = 0
    port.s_axis_tlast.value = 0


async def held_and_sample(bench: Bench, sample: int) -> None:
    """A cool sample held while a paused tail keeps the drain open; the tail
    then goes and the next cool sample is swept around the cycle in which
    the held change is applied."""
    hot, cool = 600, 100
    period = 40
    source = bench.num_nodes - 1

    async def setup() -> None:
        await bench.reset()
        await bench.apb(ROOT, REG_THRESH, True, 400 | 200 << 16)
        await bench.apb(ROOT, REG_SAMPLE_PERIOD, True, period)
        bench.temps(hot)

    # Calibration: confirmation cycle once the tail is released
    resume = sample + 2 * period + 10
    await setup()
    packet = cocotb.start_soon(paused_packet(bench, source, ROOT, sample - 20, resume))
    await bench.until(sample + 2)
    bench.temps(cool)
    await bench.until(resume + 80)
    await packet
    confirmations = [label - 1 for label, old, new in bench.changes
                     if new.drained and not old.drained]
    applied = [label - 1 for label, old, new in bench.changes
               if old.epoch != new.epoch and label > sample + 2]
    if not confirmations or not applied or applied[0] != confirmations[0] + 1:
        bench.fail("held change not applied in the cycle after confirmation: confirmed %s, "
                   "applied %s" % (confirmations, applied))
        return
    application = applied[0]
    bench.log.info("held change applied %d cycles after the tail was released",
                   application - resume)

    # The third sample swept around the application
    outcomes = []
    for delta in range(-2, 3):
        await setup()
        third_gap = application + delta - (sample + period)
        packet = cocotb.start_soon(paused_packet(bench, source, ROOT, sample - 20, resume))
        await bench.until(sample + 2)
        bench.temps(cool)
        # The gap after the second sample is set before it is taken
        await bench.apb_at(ROOT, sample + period - 4, REG_SAMPLE_PERIOD, True, third_gap)

        # A second cool code shows in CTRL_STATUS that the third sample was taken
        await bench.until(sample + period + 2)
        bench.temps(cool + 20)
        await bench.until(application + delta + 1)
        last_max = await bench.apb(ROOT, REG_CTRL_STATUS) >> 16 & 0x3FF
        if last_max != cool + 20:
            bench.fail("offset %+d: CTRL_STATUS last sampled maximum %d, expected %d from the "
                       "third sample" % (delta, last_max, cool + 20))
        await bench.until(application + 50)
        await packet
        routing = (bench.word.mode, bench.word.lth)
        if not bench.flips_between(application + 1, application + 1):
            bench.fail("held change not applied in cycle %d as in the calibration"
                       % application)

        # Model over the same cycles, with the second drain confirmed where
        # the mesh confirmed it
        events = {sample: {"sample": hot}, sample + period: {"sample": cool},
                  application - 1: {"confirm": True}}
        events.setdefault(application + delta, {})["sample"] = cool + 20
        later = [label - 1 for label, old, new in bench.changes
                 if new.drained and not old.drained and label > application + 1]
        if later:
            events.setdefault(later[0], {})["confirm"] = True
        model, _ = run_model(bench.mz, 400, 200, events)
        steps = [(label - 1 - application, (new.mode, new.lth), new.drained)
                 for label, old, new in bench.changes if label > application - 4]
        outcomes.append((delta, routing))
        if routing != model.routing():
            bench.fail("sample %+d cycles from the application of a held change: routing %s, "
                       "model %s; state word changes (cycle from the application, routing, "
                       "drained): %s" % (delta, routing, model.routing(), steps))
    bench.log.info("Sample around a held change, offset and final routing: %s", outcomes)


# -----------------------------------------------------------------------------
# Tests of the simultaneous events
# -----------------------------------------------------------------------------
@cocotb.test()
async def reg_simultaneous(dut):
    bench = Bench(dut)
    if not bench.cfg.thermal_en:
        raise TestFailure("reg_simultaneous needs the THERMAL_EN = 1 build")
    await bench.start()
    await w1c_and_event(bench, 1)
    sample = await first_sample(bench, 300)
    bench.log.info("first sample in cycle %d after reset", sample)
    await thresh_and_sample(bench, sample)
    await period_write(bench, sample)
    await sample_and_confirm(bench, sample)
    bench.finish()


@cocotb.test()
async def reg_held_sample(dut):
    bench = Bench(dut)
    if not bench.cfg.thermal_en:
        raise TestFailure("reg_held_sample needs the THERMAL_EN = 1 build")
    await bench.start()
    sample = await first_sample(bench, 300)
    await held_and_sample(bench, sample)
    bench.finish()


# -----------------------------------------------------------------------------
# Error counters to saturation
# -----------------------------------------------------------------------------
ERRORS = {
    # kind: (beats of the shortest packet that makes the error, counter, status bit)
    "runt": (1, REG_ERR_RUNT, IRQ_RUNT),
    "dest": (2, REG_ERR_DEST, IRQ_DEST),
    "long": (9, REG_ERR_LONG, IRQ_LONG),
}


async def drive_errors(clk, port: Ports, kind: str, count: int, tdest: int) -> None:
    """Offers count error packets back to back, one beat per cycle, with no
    per-cycle check. TREADY must stay high throughout; the exact counter
    value read afterwards shows that it did."""
    beats = ERRORS[kind][0]
    await RisingEdge(clk)
    await Timer(1, unit="ns")
    port.s_axis_tdest.value = tdest
    port.s_axis_tuser.value = 0
    port.s_axis_tvalid.value = 1
    if beats == 1:
        port.s_axis_tlast.value = 1
        await Timer(count * CLOCK_NS, unit="ns")
    else:
        # TLAST runs as a clock, high in the last beat of every packet, so
        # that the simulator needs no Python call per beat
        last = Clock(port.s_axis_tlast, beats * CLOCK_NS, unit="ns", period_high=CLOCK_NS)
        last.start(start_high=False)
        await Timer(count * beats * CLOCK_NS, unit="ns")
        last.stop()
    port.s_axis_tvalid.value = 0
    port.s_axis_tlast.value = 0


def plain_apb(clk, port: Ports, failures: list):
    """APB accesses with no cycle bookkeeping, for the long runs."""
    async def access(address: int, write: bool = False, value: int = 0) -> int:
        await Timer(1, unit="ns")
        port.psel.value = 1
        port.penable.value = 0
        port.pwrite.value = int(write)
        port.paddr.value = address
        port.pwdata.value = value
        port.pstrb.value = 0xF if write else 0
        await RisingEdge(clk)
        await Timer(1, unit="ns")
        port.penable.value = 1
        await RisingEdge(clk)
        data = int(port.prdata.value)
        if int(port.pslverr.value) or not int(port.pready.value):
            failures.append("APB access to 0x%03x failed" % address)
        await Timer(1, unit="ns")
        port.psel.value = 0
        port.penable.value = 0
        await RisingEdge(clk)
        return data
    return access


async def saturate(clk, port: Ports, apb, kind: str, tdest: int, irq, failures: list) -> None:
    """Drives one counter to 0xFFFF and two errors past it. apb(address,
    write, value) accesses the node's registers."""
    _, counter, bit = ERRORS[kind]
    await apb(REG_IRQ_ENABLE, True, bit)
    bulk = COUNTER_MAX - 2
    await drive_errors(clk, port, kind, bulk, tdest)
    for _ in range(12):
        await RisingEdge(clk)
    expected = bulk
    value = await apb(counter)
    if value != expected:
        failures.append("%s counter %d after %d errors" % (kind, value, expected))
        expected = value
    for extra in range(4):
        await apb(REG_IRQ_STATUS, True, bit)
        if int(irq.value) != 0:
            failures.append("%s: irq_o high after W1C" % kind)
        await drive_errors(clk, port, kind, 1, tdest)
        for _ in range(12):
            await RisingEdge(clk)
        expected = min(expected + 1, COUNTER_MAX)
        value = await apb(counter)
        status = await apb(REG_IRQ_STATUS)
        if value != expected:
            failures.append("%s counter 0x%04x after error %d near the limit, expected 0x%04x"
                            % (kind, value, extra + 1, expected))
        if not status & bit or int(irq.value) != 1:
            failures.append("%s: status 0x%02x irq_o %s after an error at count 0x%04x"
                            % (kind, status, irq.value, value))
    await apb(REG_IRQ_STATUS, True, 0x1F)
    await apb(REG_IRQ_ENABLE, True, 0)


@cocotb.test()
async def err_saturation(dut):
    """Runts and bad destinations on two nodes of the mesh at once."""
    bench = Bench(dut)
    await bench.start(watch=False)
    mx = bench.mesh[0]
    if mx >= 8:
        raise TestFailure("err_saturation needs a mesh narrower than 8 in x")
    failures: List[str] = []
    jobs = []
    accesses = {}
    for k, kind, tdest in ((1, "runt", 0), (2, "dest", pack_coord((mx, 0, 0)))):
        accesses[k] = plain_apb(dut.clk_i, bench.node(k), failures)
        jobs.append(cocotb.start_soon(saturate(dut.clk_i, bench.node(k), accesses[k], kind,
                                               tdest, dut.g_tb[k].irq, failures)))
    for job in jobs:
        await job
    for k, counter in ((1, REG_ERR_RUNT), (2, REG_ERR_DEST)):
        for other in (REG_ERR_RUNT, REG_ERR_LONG, REG_ERR_DEST):
            if other != counter and await accesses[k](other) != 0:
                failures.append("node %d counter 0x%03x counted another kind" % (k, other))
    if failures:
        raise TestFailure("; ".join(failures))


@cocotb.test()
async def node_err_long(dut):
    """Over-long packets of nine beats on the node testbench, addressed to
    the node itself so that the cut packets leave through its own egress."""
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
    config = RunConfig()
    dut.rst_ni.value = 0
    for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot",
                 "temp_code", "s_axis_tvalid", "s_axis_tdata", "s_axis_tlast",
                 "s_axis_tdest", "s_axis_tuser"):
        getattr(dut, name).value = 0
    dut.m_axis_tready.value = 1
    for port in range(NUM_DIRS):
        link = dut.g_link[port]
        for name in ("in_valid", "in_vc", "in_head", "in_tail", "in_header", "in_data",
                     "credit_in_valid", "credit_in_vc", "sb_in_bits"):
            getattr(link, name).value = 0
    dut.g_link[WEST].sb_in_bits.value = reset_word(config.mesh[2]).pack()
    for _ in range(4):
        await RisingEdge(dut.clk_i)
    await Timer(1, unit="ns")
    dut.rst_ni.value = 1
    for _ in range(4):
        await RisingEdge(dut.clk_i)

    failures: List[str] = []
    apb = plain_apb(dut.clk_i, Ports(dut), failures)
    await saturate(dut.clk_i, Ports(dut), apb, "long", pack_coord((1, 0, 0)), dut.irq, failures)
    for other in (REG_ERR_RUNT, REG_ERR_DEST):
        if await apb(other) != 0:
            failures.append("counter 0x%03x counted an over-long packet" % other)
    if failures:
        raise TestFailure("; ".join(failures))

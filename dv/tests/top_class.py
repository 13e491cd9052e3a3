# =============================================================================
# top_class.py : class buffers and per-class flow control at the local port
# =============================================================================

import math
from collections import deque

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from class_flow import ClassReady, EgressTile, SpaceCheck, SpaceSource
from mesh_env import MeshEnv, TestFailure
from sw_model.flow import (
    VC_SLOTS,
    admission_period,
    transient_gaps,
    transient_period,
    transient_rate,
)
from sw_model.packets import Tag
from sw_model.regulation import Regulation
from sw_model.routing import EAST, MODE_THB
from top_ni import REG_CTRL_STATUS, REG_IRQ_STATUS, REG_THROTTLE_FLOOR
from top_thermal import (
    IRQ_DRAIN_STALL,
    ROOT,
    STATUS_HELD,
    STATUS_STALL,
    configure,
    drive_all,
    needs_thermal,
    wait_word,
)
from top_traffic import backlog, write_measurement

CODE_COOL = 100
CODE_MID = 300
CODE_HOT = 700
T_L = 500
T_S = 200


def fail_on(failures) -> None:
    if failures:
        raise TestFailure("; ".join(failures[:6]))


# -----------------------------------------------------------------------------
# Four two-flit packets parked in one VC
# -----------------------------------------------------------------------------
@cocotb.test()
async def vc_park_deep(dut):
    """A blocked egress fills its class buffer and the input VC in front of
    it with two-flit packets, four heads in each VC, first with TREADY low
    and then with class 0 ready low. A second round mixes sources and
    destinations, so that the parked heads differ, and the scoreboard checks
    every header on every hop and at the egress."""
    env = MeshEnv(dut)
    await env.start()
    ready = ClassReady(env)
    target = env.index((1, 0, 0))
    west = env.index((0, 0, 0))
    link = west * 6 + EAST
    sink = env.sinks[target]
    failures = []
    lines = []

    # One source, one path: the link carries exactly what the buffers hold
    for hold in ("TREADY low", "class 0 ready low"):
        if hold == "TREADY low":
            sink.pause = True
        else:
            ready.set(target, 0, 0)
        link_before = env.link_flits[link]
        accepted_before = env.node_accepted[west]
        packets = [env.random_packet(west, target, length=2, msg_class=0) for _ in range(12)]
        for packet in packets:
            env.send(packet)
        await ClockCycles(dut.clk_i, 300)
        into = env.link_flits[link] - link_before
        accepted = env.node_accepted[west] - accepted_before
        delivered = sum(1 for p in packets if p.delivered)

        # The egress buffer and the West input VC hold eight flits each, and
        # with TREADY low the head of the first packet waits in the output stage
        expected = 2 * VC_SLOTS + (1 if hold == "TREADY low" else 0)
        lines.append("%s: %d flits into the blocked node, expected %d; %d of 24 beats "
                     "accepted at the source" % (hold, into, expected, accepted))
        env.log.info(lines[-1])
        if delivered:
            failures.append("%s: %d packets delivered while blocked" % (hold, delivered))
        if into != expected:
            failures.append("%s: %d flits reached the blocked node, expected %d"
                            % (hold, into, expected))
        if accepted != 24:
            failures.append("%s: source accepted %d of 24 beats" % (hold, accepted))
        sink.pause = False
        ready.set(target, 0, 1)
        await env.wait_delivered(4000, hold)

    # Mixed sources and destinations, both classes, from sources that obey
    # the space, so that class 1 never waits behind a held class 0 packet
    feeders = [k for k in range(env.num_nodes) if k != target]
    spaced = {k: SpaceSource(env, k) for k in feeders}
    for hold in ("TREADY low", "class 0 ready low"):
        if hold == "TREADY low":
            sink.pause = True
        else:
            ready.set(target, 0, 0)
        packets = []
        for _ in range(8):
            for src in feeders:
                if env.rng.random() < 0.7:
                    dst = target
                else:
                    dst = env.rng.choice([k for k in range(env.num_nodes) if k != src])
                msg_class = 0 if hold == "TREADY low" or env.rng.random() < 0.7 else 1
                packet = env.random_packet(src, dst, length=2, msg_class=msg_class)
                packets.append(packet)
                spaced[src].send(packet)
        await ClockCycles(dut.clk_i, 400)
        class0 = sum(1 for p in packets if p.delivered and p.msg_class == 0
                     and env.index(p.dst) == target)
        class1 = sum(1 for p in packets if p.delivered and p.msg_class == 1
                     and env.index(p.dst) == target)
        offered1 = sum(1 for p in packets if p.msg_class == 1 and env.index(p.dst) == target)
        lines.append("mixed, %s: %d class 0 and %d of %d class 1 packets delivered to the "
                     "blocked node while held" % (hold, class0, class1, offered1))
        env.log.info(lines[-1])
        if class0:
            failures.append("mixed, %s: %d class 0 packets delivered while held" % (hold, class0))
        if hold != "TREADY low" and class1 < offered1:
            failures.append("mixed, %s: %d of %d class 1 packets delivered while class 0 "
                            "was held" % (hold, class1, offered1))
        sink.pause = False
        ready.set(target, 0, 1)
        while not all(source.idle() for source in spaced.values()):
            await ClockCycles(dut.clk_i, 16)
        await env.wait_delivered(8000, "mixed " + hold)
    write_measurement("vc_park_deep", lines)
    env.check()
    fail_on(failures)


# -----------------------------------------------------------------------------
# Class 0 ready lowered at every phase of a packet boundary
# -----------------------------------------------------------------------------
SWEEP_OFFSETS = range(-3, 4)
SWEEP_REPEATS = 3
SWEEP_HOLD = 24
SWEEP_TRIALS = 240


@cocotb.test()
async def class_ready_sweep(dut):
    """Every other node keeps a backlog of packets to one tile, first of
    class 0 only, so that the pick at a tail is always a class 0 packet, then
    of both classes. The tile lowers class 0 ready at a cycle offset from -3
    to +3 relative to the tail of the class 0 packet it is receiving, keeping
    room for one more packet, since a pick in the cycle before the drop may
    still be presented (interface datasheet, egress class ready). It then
    holds the level low for a while. Any head picked with its ready low, and
    any class 0 packet beyond that room, is an error."""
    env = MeshEnv(dut)
    await env.start()
    env.set_sink_backpressure(0.0)
    ready = ClassReady(env)
    target = env.index((1, 0, 0))
    tile = EgressTile(env, target, ready)
    others = [k for k in range(env.num_nodes) if k != target]
    stop = {"now": False}
    share = {0: 3, 1: 0}

    # Sources obey the space, so class 1 never waits behind a held class 0 packet
    async def feed(node):
        source = SpaceSource(env, node)
        while not stop["now"]:
            for msg_class in (0, 1):
                while source.pending(msg_class) < share[msg_class]:
                    source.send(env.random_packet(node, target, msg_class=msg_class))
            await ClockCycles(dut.clk_i, 4)

    feeders = [cocotb.start_soon(feed(k)) for k in others]
    await ClockCycles(dut.clk_i, 200)
    lines = []
    failures = []

    for phase, class1_share in (("class 0 only", 0), ("both classes", 1)):
        share[1] = class1_share
        await ClockCycles(dut.clk_i, 100)
        plan = [offset for offset in SWEEP_OFFSETS for _ in range(SWEEP_REPEATS)]
        env.rng.shuffle(plan)
        state = {"mode": "high", "drop": None, "reference": None, "trials": 0, "wait": 0}
        achieved = {}
        at_drop = {}
        class1_while_low = [0]

        def policy(cycle, event):
            mode = state["mode"]
            if mode == "high":
                if state["wait"] > 0:
                    state["wait"] -= 1
                    return
                if event is None or event[0] != "head" or event[1] != 0:
                    return
                tag = event[2]
                offset = plan[state["trials"] % len(plan)]
                drop = cycle + tag.length - 1 + offset
                if drop <= cycle:
                    return
                state.update(mode="armed", drop=drop, reference=tag.packet_id)
            if state["mode"] == "armed":
                if cycle == state["drop"] - 1:
                    tile.set_ready(0, 0)
                    tile.room[0] = 1
                    state["mode"] = "low"
                return
            if event is not None and event[0] == "head" and event[1] == 1:
                class1_while_low[0] += 1
            if cycle == state["drop"] + SWEEP_HOLD - 1:
                tile.set_ready(0, 1)
                tile.room[0] = None
                tail = next((c for c, _, pid in reversed(tile.tails)
                             if pid == state["reference"]), None)
                state["offset"] = None if tail is None else state["drop"] - tail
                if tail is not None:
                    achieved[state["offset"]] = achieved.get(state["offset"], 0) + 1
                state["trials"] += 1
                state.update(mode="high", wait=env.rng.randint(0, 4))

        # The offset of a trial is known once its reference tail is seen, so
        # a head at the drop cycle is filed under the offset when the level rises
        def file_heads(cycle, event):
            if state["mode"] == "low" and event is not None and event[0] == "head" \
                    and event[1] == 0 and cycle == state["drop"]:
                state["head_at_drop"] = True

        def close(cycle, event):
            if state["mode"] == "high" and state.pop("head_at_drop", False):
                offset = state.get("offset")
                at_drop[offset] = at_drop.get(offset, 0) + 1

        tile.listeners.extend((file_heads, policy, close))
        for _ in range(SWEEP_TRIALS * 60):
            await RisingEdge(dut.clk_i)
            covered = all(achieved.get(o, 0) >= SWEEP_REPEATS for o in SWEEP_OFFSETS)
            if state["mode"] == "high" and (covered or state["trials"] >= SWEEP_TRIALS):
                break
        for listener in (file_heads, policy, close):
            tile.listeners.remove(listener)
        tile.set_ready(0, 1)
        tile.room[0] = None

        lines.append("%s: %d trials, drop offset from the tail (trials, class 0 heads at the "
                     "drop cycle): %s; class 1 heads while class 0 was low %d"
                     % (phase, state["trials"],
                        ", ".join("%+d: %d, %d" % (o, achieved[o], at_drop.get(o, 0))
                                  for o in sorted(achieved)), class1_while_low[0]))
        env.log.info(lines[-1])
        missing = [o for o in SWEEP_OFFSETS if achieved.get(o, 0) < SWEEP_REPEATS]
        if missing:
            failures.append("%s: offsets %s reached fewer than %d times"
                            % (phase, missing, SWEEP_REPEATS))
        if class1_share and not class1_while_low[0]:
            failures.append("no class 1 packet was delivered while class 0 ready was low")
        if not class1_share and not at_drop.get(1, 0):
            failures.append("class 0 only: no head was presented in the drop cycle at offset "
                            "+1, so the pick at the tail was never exercised")

    stop["now"] = True
    for task in feeders:
        await task
    await env.wait_delivered(20000)
    lines.append("late picks %d, packets without room %d" % (tile.late_picks, tile.no_room))
    env.log.info(lines[-1])
    write_measurement("class_ready_sweep", lines)
    env.check()
    fail_on(failures)


# -----------------------------------------------------------------------------
# Epoch flip under load: the transient of the new VC
# -----------------------------------------------------------------------------
TRANSIENT_WINDOW = 250
TRANSIENT_LENGTH = 8
FLIP_WARMUP = 300
FLIP_BEFORE = 300
FLIP_AFTER = 600
FLIP_BIN = 100


class LinkVcCounter:
    """Cycle and head flag of every flit of one link, by VC."""

    def __init__(self, env: MeshEnv, link: int):
        self.env = env
        self.link = link
        self.cycle = 0
        self.counts = {}
        self.first = {}
        self.flits = {}
        self._task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        edge = RisingEdge(dut.clk_i)
        valid_handle = dut.mon_link_valid
        head_handle = dut.mon_link_head
        vc_handle = dut.mon_link_vc[self.link]
        while True:
            await edge
            self.cycle += 1
            if int(valid_handle.value) >> self.link & 1:
                vc = int(vc_handle.value)
                head = bool(int(head_handle.value) >> self.link & 1)
                self.counts[vc] = self.counts.get(vc, 0) + 1
                self.first.setdefault(vc, self.env.cycle)
                self.flits.setdefault(vc, []).append((self.cycle, head))

    def stop(self):
        self._task.cancel()


def check_transient(flits, start, end, span_cycles, gaps):
    """Checks every flit whose cycle lies in [start, end): the flit one packet
    length later must follow after exactly span_cycles, and the next flit
    after the gap of its place in the packet. Returns the failures and the
    gaps seen, by place."""
    length = len(gaps)
    failures = []
    seen = {}
    place = None
    for n, (cycle, head) in enumerate(flits):
        if head:
            if place is not None and place != length - 1:
                failures.append("head at cycle %d after %d flits of a packet"
                                % (cycle, place + 1))
            place = 0
        elif place is not None:
            place += 1
        if not start <= cycle < end:
            continue
        if place is None:
            failures.append("flit at cycle %d before the first head" % cycle)
            continue
        if place >= length:
            failures.append("flit at cycle %d is flit %d of a packet" % (cycle, place))
            continue
        if n + length >= len(flits):
            failures.append("flit at cycle %d has no flit %d places later" % (cycle, length))
            continue
        span = flits[n + length][0] - cycle
        gap = flits[n + 1][0] - cycle
        seen.setdefault(place, set()).add(gap)
        if span != span_cycles:
            failures.append("flit at cycle %d: flit %d places later after %d cycles, "
                            "specified %d" % (cycle, length, span, span_cycles))
        if gap != gaps[place]:
            failures.append("flit %d of a packet at cycle %d: next flit after %d cycles, "
                            "specified %d" % (place, cycle, gap, gaps[place]))
    return failures, seen


class AcceptRecorder:
    """Beats accepted at every slave port, with their packet numbers."""

    def __init__(self, env: MeshEnv):
        self.env = env
        self.beats = []
        self._task = cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        edge = RisingEdge(dut.clk_i)
        handles = [dut.mon_in_tag[k] for k in range(self.env.num_nodes)]
        while True:
            await edge
            fire = int(dut.mon_in_fire.value)
            k = 0
            while fire:
                if fire & 1:
                    tag = Tag.unpack(int(handles[k].value))
                    self.beats.append((self.env.cycle, k, tag.packet_id))
                fire >>= 1
                k += 1

    def stop(self):
        self._task.cancel()


@cocotb.test()
async def flip_transient(dut):
    """First a directed worst case on a line of three nodes: the old class 0
    VC of a link holds eight flits behind a blocked tile at the flip, and every
    eight flits of the new VC on that link must span exactly 21 cycles, with
    the gaps of the datasheet at each place in the packet. Then a flip under
    saturation: every node keeps a backlog of uniform random packets, the
    accepted rate of the new epoch is measured per node through the
    transient, and the ingress space of every NI is checked all along."""
    env = MeshEnv(dut)
    needs_thermal(env)
    if env.mesh[0] < 3:
        raise TestFailure("this test needs a mesh at least three nodes wide")
    await env.start()
    check = SpaceCheck(env)
    check.start()
    await configure(env, T_L, T_S, 64)
    drive_all(env, CODE_MID)
    await ClockCycles(dut.clk_i, 200)
    failures = []
    lines = []

    # Old VC of link A.East full behind the blocked tile at C
    a, b, c = (env.index((x, 0, 0)) for x in range(3))
    link = a * 6 + EAST
    env.sinks[c].pause = True
    accepted_before = env.node_accepted[a]
    link_before = env.link_flits[link]
    for _ in range(16):
        env.send(env.random_packet(a, c, length=2, msg_class=0))
    await ClockCycles(dut.clk_i, 300)
    accepted = env.node_accepted[a] - accepted_before
    lines.append("blocked path: %d of 32 beats accepted at A, %d flits on A.East"
                 % (accepted, env.link_flits[link] - link_before))
    env.log.info(lines[-1])
    if accepted != 32:
        failures.append("source A accepted %d of 32 beats before the flip" % accepted)

    before = env.ctrl_word
    drive_all(env, CODE_HOT)
    # The new sample period starts only after the first sample, 1024 cycles after reset
    await wait_word(env, lambda w: w.epoch != before.epoch, 1200, "flip with the old VC full")
    drive_all(env, CODE_MID)
    new_vc = env.ctrl_word.epoch << 1
    counter = LinkVcCounter(env, link)
    stop = {"now": False}
    streamer = cocotb.start_soon(backlog(env, a, stop, lambda node: b, length=8, msg_class=0))
    for _ in range(400):
        await RisingEdge(dut.clk_i)
        if new_vc in counter.first:
            break
    else:
        failures.append("no new-epoch flit on A.East within 400 cycles of the flip")
    await ClockCycles(dut.clk_i, 20)
    start_count = counter.counts.get(new_vc, 0)
    old_count = counter.counts.get(new_vc ^ 2, 0)
    start_accept = env.node_accepted[a]
    start_cycle = counter.cycle + 1
    await ClockCycles(dut.clk_i, TRANSIENT_WINDOW)
    rate = (counter.counts.get(new_vc, 0) - start_count) / TRANSIENT_WINDOW
    ingress = (env.node_accepted[a] - start_accept) / TRANSIENT_WINDOW
    old_moved = counter.counts.get(new_vc ^ 2, 0) - old_count

    # Flits past the window close the spans of its last flits
    span_cycles = transient_period(TRANSIENT_LENGTH)
    gaps = transient_gaps(TRANSIENT_LENGTH)
    await ClockCycles(dut.clk_i, 2 * span_cycles)
    end_cycle = start_cycle + TRANSIENT_WINDOW
    flits = counter.flits.get(new_vc, [])
    measured = sum(1 for cycle, _ in flits if start_cycle <= cycle < end_cycle)
    problems, seen = check_transient(flits, start_cycle, end_cycle, span_cycles, gaps)
    lines.append("new VC on A.East with the old VC holding eight: %d flits in %d cycles, "
                 "%.3f flits/cycle, specified %.3f (%d cycles per %d flits); %d old-VC "
                 "flits on the link meanwhile; A accepted %.3f beats/cycle"
                 % (measured, TRANSIENT_WINDOW, rate, transient_rate(TRANSIENT_LENGTH),
                    span_cycles, TRANSIENT_LENGTH, old_moved, ingress))
    env.log.info(lines[-1])
    lines.append("cycles to the next flit by place in the packet: %s, specified %s; "
                 "%d flits checked, %d failed the span or the gap"
                 % (" ".join("/".join(str(g) for g in sorted(seen.get(p, ())))
                             for p in range(len(gaps))),
                    " ".join(str(g) for g in gaps), measured, len(problems)))
    env.log.info(lines[-1])
    if not measured:
        failures.append("no new-VC flit on A.East in the measurement window")
    failures.extend("new VC past the full old VC: " + p for p in problems[:4])
    stop["now"] = True
    await streamer
    counter.stop()
    env.sinks[c].pause = False
    await env.wait_delivered(8000, "blocked path")
    await wait_word(env, lambda w: w.drained, 4000, "drain after the directed flip")

    # Flip under saturation
    stop = {"now": False}
    feeders = [cocotb.start_soon(backlog(env, k, stop)) for k in range(env.num_nodes)]
    await ClockCycles(dut.clk_i, FLIP_WARMUP)
    recorder = AcceptRecorder(env)
    await ClockCycles(dut.clk_i, FLIP_BEFORE)
    before = env.ctrl_word
    drive_all(env, CODE_COOL)
    flip = await wait_word(env, lambda w: w.epoch != before.epoch, 400, "flip under saturation")
    drive_all(env, CODE_MID)
    new_epoch = env.ctrl_word.epoch
    await ClockCycles(dut.clk_i, FLIP_AFTER)
    recorder.stop()
    stop["now"] = True
    for task in feeders:
        await task
    await env.wait_delivered(40000, "saturation flip")
    await wait_word(env, lambda w: w.drained, 8000, "drain after the saturation flip")
    check.stop()

    # Beats per node in 100-cycle bins: all beats before the flip, new-epoch
    # beats after it
    before_bins = FLIP_BEFORE // FLIP_BIN
    after_bins = FLIP_AFTER // FLIP_BIN
    counts = {index: [0] * env.num_nodes for index in range(-before_bins, after_bins)}
    unknown = 0
    for cycle, k, packet_id in recorder.beats:
        packet = env.sb.packets.get(packet_id)
        if packet is None or packet.stamp is None:
            unknown += 1
            continue
        index = (cycle - flip) // FLIP_BIN
        if index in counts and (index < 0 or packet.stamp[2] == new_epoch):
            counts[index][k] += 1
    if unknown:
        failures.append("%d accepted beats without a stamped packet" % unknown)
    for index in sorted(counts):
        rates = [n / FLIP_BIN for n in counts[index]]
        what = "all beats" if index < 0 else "new epoch"
        lines.append("%s, cycles %d to %d from the flip: node rate %.3f to %.3f, mean %.3f "
                     "flits/cycle, %d nodes with none"
                     % (what, index * FLIP_BIN, (index + 1) * FLIP_BIN, min(rates), max(rates),
                        sum(rates) / len(rates), rates.count(0.0)))
        env.log.info(lines[-1])
    totals = [sum(counts[index][k] for index in range(after_bins))
              for k in range(env.num_nodes)]
    stopped = [k for k in range(env.num_nodes) if totals[k] == 0]
    if stopped:
        failures.append("nodes %s accepted no new-epoch beat in the %d cycles after the flip"
                        % (stopped[:8], FLIP_AFTER))
    lines.append("space check: %d beats covered by the space, %d first beats, largest space %d"
                 % (check.covered_beats, sum(check.first_beats), check.max_space))
    env.log.info(lines[-1])
    write_measurement("flip_transient", lines)
    env.check()
    fail_on(failures)


# -----------------------------------------------------------------------------
# Drain held by a class 0 back-pressuring tile under the throttle
# -----------------------------------------------------------------------------
TILE_SLOTS = 3
TILE_SERVICE = 40
DRAIN_FLOOR = 2
DRAIN_PERIOD = 64
REQUESTS_IN_FLIGHT = 2


class ServerTile:
    """A tile that serves class 0 requests one at a time and answers each
    with a two-beat class 1 response. A request holds one of its slots from
    its head until the response has been accepted at its own slave port.
    Class 0 ready is a register, high only while two slots are free."""

    def __init__(self, env: MeshEnv, node: int, ready: ClassReady):
        self.env = env
        self.node = node
        self.tile = EgressTile(env, node, ready)
        self.source = SpaceSource(env, node)
        self.held = 0
        self.queue = deque()
        self.busy_until = 0
        self.answers = {}
        self.waiting = set()
        self.low_cycles = 0
        self.tile.room[0] = TILE_SLOTS
        self.tile.listeners.append(self._cycle)

    def _cycle(self, cycle, event):
        if event is not None and event[1] == 0:
            if event[0] == "head":
                self.held += 1
            elif event[0] == "tail":
                self.queue.append(event[2])
        if self.queue and cycle >= self.busy_until:
            tag = self.queue.popleft()
            self.busy_until = cycle + TILE_SERVICE
            request = self.env.sb.packets[tag.packet_id]
            response = self.env.random_packet(self.node, request.src_node, length=2,
                                              msg_class=1)
            self.answers[tag.packet_id] = response
            self.waiting.add(response.packet_id)
            self.source.send(response)
        while self.source.done_ids:
            done = self.source.done_ids.pop()
            if done in self.waiting:
                self.waiting.discard(done)
                self.held -= 1
        free = TILE_SLOTS - self.held
        self.tile.room[0] = free
        level = 1 if free >= 2 else 0
        if not level:
            self.low_cycles += 1
        self.tile.set_ready(0, level)


@cocotb.test()
async def drain_tile_hold(dut):
    """A server tile back-pressures class 0 while its slots are full, so
    old-epoch requests wait in its egress after a flip. A cool sample then
    leaves a change held, and a hot sample at the server turns the throttle
    on at a floor of two flits per 256 cycles, which slows the responses
    that free its slots. The drain must still complete, the held change must
    follow in the next cycle, and the server's injection must keep to the
    floor."""
    env = MeshEnv(dut)
    needs_thermal(env)
    await env.start()
    env.set_sink_backpressure(0.0)
    check = SpaceCheck(env)
    check.start()
    mz = env.mesh[2]
    server = env.num_nodes - 1
    await configure(env, T_L, T_S, DRAIN_PERIOD)
    await env.apb_write(ROOT, REG_THROTTLE_FLOOR, DRAIN_FLOOR)
    codes = [CODE_MID] * env.num_nodes
    env.set_temperatures(codes)
    ready = ClassReady(env)
    tile = ServerTile(env, server, ready)
    model = Regulation(mz, T_L, T_S, DRAIN_FLOOR)
    failures = []
    lines = []

    # Requesters keep two requests in flight each
    stop = {"now": False}
    sources = {}

    async def requester(node):
        source = SpaceSource(env, node)
        sources[node] = source
        issued = []
        while not stop["now"]:
            issued = [p for p in issued
                      if p not in tile.answers or not tile.answers[p].delivered]
            if len(issued) < REQUESTS_IN_FLIGHT:
                packet = env.random_packet(node, server, length=env.rng.randint(2, 4),
                                           msg_class=0)
                issued.append(packet.packet_id)
                source.send(packet)
            await ClockCycles(dut.clk_i, env.rng.randint(1, 6))

    tasks = [cocotb.start_soon(requester(k)) for k in range(env.num_nodes) if k != server]
    await ClockCycles(dut.clk_i, 400)
    if not tile.low_cycles:
        failures.append("the server never lowered class 0 ready during warm-up")

    # Flip by a hot sample at the server
    codes[server] = CODE_HOT
    env.set_temperatures(codes)
    before = env.ctrl_word
    # The new sample period starts only after the first sample, 1024 cycles after reset
    first_flip = await wait_word(env, lambda w: w.epoch != before.epoch, 1200, "first flip")
    model.sample(CODE_HOT)
    env.set_temperatures([CODE_COOL] * env.num_nodes)
    if (env.ctrl_word.mode, env.ctrl_word.lth) != model.routing():
        failures.append("first flip to %s, model %s" % (env.ctrl_word, model.routing()))

    # A cool sample while the drain is pending leaves a change held
    held = False
    for _ in range(4 * DRAIN_PERIOD // 4):
        status = await env.apb_read(ROOT, REG_CTRL_STATUS)
        if status & STATUS_HELD:
            held = True
            break
        if env.ctrl_word.drained:
            break
    if not held:
        raise TestFailure("no change held after the cool sample (drained %d); the tile did "
                          "not hold the drain long enough for this test"
                          % env.ctrl_word.drained)
    model.sample(CODE_COOL)

    # A hot sample at the server while still unconfirmed: throttle and stall
    codes = [CODE_MID] * env.num_nodes
    codes[server] = CODE_HOT
    env.set_temperatures(codes)
    throttle_on = await wait_word(env, lambda w: w.throttle, 4 * DRAIN_PERIOD, "throttle on")
    model.sample(CODE_HOT)
    if env.ctrl_word.drained:
        failures.append("drain confirmed before the throttle engaged")
    status = await env.apb_read(ROOT, REG_CTRL_STATUS)
    irq = await env.apb_read(ROOT, REG_IRQ_STATUS)
    if not status & STATUS_STALL or not status & STATUS_HELD:
        failures.append("CTRL_STATUS 0x%08x without drain stall and change held" % status)
    if not irq & IRQ_DRAIN_STALL:
        failures.append("IRQ_STATUS 0x%08x without DRAIN_STALL" % irq)

    # The drain completes at the floor, then the held change follows
    accepted_start = env.node_accepted[server]
    await wait_word(env, lambda w: w.drained, 60000, "drain under the throttle")
    drained = next(cycle for cycle, old, new in env.ctrl_events
                   if cycle >= first_flip and new.drained and not old.drained)
    throttled = drained - throttle_on
    injected = env.node_accepted[server] - accepted_start
    limit = math.ceil(throttled / 256) * DRAIN_FLOOR + 16
    await ClockCycles(dut.clk_i, 4)
    model.confirm()
    model.apply_held()
    applied = next(((cycle, new) for cycle, old, new in env.ctrl_events
                    if cycle > drained and new.epoch != old.epoch), None)
    lines.append("flip at %d, throttle at %d, drained at %d (%d cycles under the throttle), "
                 "server injected %d flits, limit %d, held change at %s"
                 % (first_flip, throttle_on, drained, throttled, injected, limit,
                    None if applied is None else applied[0]))
    env.log.info(lines[-1])
    if applied is None or applied[0] != drained + 1:
        failures.append("held change applied at %s, expected in cycle %d after the drain"
                        % (None if applied is None else applied[0], drained + 1))
    elif (applied[1].mode, applied[1].lth) != model.routing():
        failures.append("held change applied as %s, model %s" % (applied[1], model.routing()))
    if injected > limit:
        failures.append("server injected %d flits in %d throttled cycles, limit %d"
                        % (injected, throttled, limit))
    if (model.routing()[0], model.routing()[1]) != (MODE_THB, mz):
        failures.append("model expected the held change to Th_B with L_th = MZ, got %s"
                        % (model.routing(),))

    # Cool down, stop the requests and let everything finish
    drive_all(env, CODE_COOL)
    await wait_word(env, lambda w: not w.throttle, 4 * DRAIN_PERIOD, "throttle off")
    stop["now"] = True
    for task in tasks:
        await task
    for _ in range(40000 // 16):
        await ClockCycles(dut.clk_i, 16)
        if all(s.idle() for s in sources.values()) and tile.source.idle() \
                and not tile.queue and not env.sb.outstanding():
            break
    await env.wait_delivered(40000, "requests and responses")
    check.stop()
    lines.append("server held class 0 ready low in %d cycles; %d requests answered"
                 % (tile.low_cycles, len(tile.answers)))
    env.log.info(lines[-1])
    write_measurement("drain_tile_hold", lines)
    env.check()
    fail_on(failures)


# -----------------------------------------------------------------------------
# A source that obeys the ingress space
# -----------------------------------------------------------------------------
SPACE_PACKETS = 10
PERIOD_TOLERANCE = 0.25


@cocotb.test()
async def space_source(dut):
    """One source offers runs of equal packets to its East neighbor, class 0
    only when the space covers the whole packet and class 1 on any non-zero
    space. The start period of each run is compared with the datasheet's
    max(L, 2L - 4) for class 0 and L for class 1. Then the neighbor lowers
    class 0 ready, and class 1 must keep one beat per cycle while class 0
    waits at the source. No beat may see TREADY low inside a packet."""
    env = MeshEnv(dut)
    await env.start()
    env.set_sink_backpressure(0.0)
    check = SpaceCheck(env)
    check.start()
    ready = ClassReady(env)
    src = env.index((0, 0, 0))
    dst = env.index((1, 0, 0))
    source = SpaceSource(env, src)
    await ClockCycles(dut.clk_i, 20)
    failures = []
    lines = []

    async def run(msg_class, length):
        first = len(source.starts)
        for _ in range(SPACE_PACKETS):
            source.send(env.random_packet(src, dst, length=length, msg_class=msg_class))
        while not source.idle():
            await ClockCycles(dut.clk_i, 4)
        await env.wait_delivered(2000)
        starts = [s[0] for s in source.starts[first:]]
        return (starts[-1] - starts[1]) / (len(starts) - 2)

    for msg_class in (0, 1):
        for length in range(2, 9):
            period = await run(msg_class, length)
            expected = admission_period(length) if msg_class == 0 else length
            lines.append("class %d, %d beats: a packet every %.2f cycles (%.3f beats/cycle), "
                         "specified %d (%.3f)" % (msg_class, length, period, length / period,
                                                  expected, length / expected))
            env.log.info(lines[-1])
            if abs(period - expected) > PERIOD_TOLERANCE:
                failures.append("class %d, %d beats: period %.2f, specified %d"
                                % (msg_class, length, period, expected))

    # Class 0 held at the destination, class 1 must still stream
    ready.set(dst, 0, 0)
    for _ in range(12):
        source.send(env.random_packet(src, dst, length=8, msg_class=0))
    for _ in range(30):
        source.send(env.random_packet(src, dst, length=8, msg_class=1))
    await ClockCycles(dut.clk_i, 80)
    beats = source.beats[1]
    window = 120
    await ClockCycles(dut.clk_i, window)
    rate = (source.beats[1] - beats) / window
    waiting = source.pending(0)
    lines.append("class 0 held at the destination: class 1 %.3f beats/cycle, %d class 0 "
                 "packets waiting at the source" % (rate, waiting))
    env.log.info(lines[-1])
    if rate < 1.0 - 0.01:
        failures.append("class 1 carried %.3f beats/cycle while class 0 was held" % rate)
    if waiting == 0:
        failures.append("no class 0 packet waited at the source while class 0 was held")
    ready.set(dst, 0, 1)
    while not source.idle():
        await ClockCycles(dut.clk_i, 8)
    await env.wait_delivered(4000)
    check.stop()

    # A class 1 packet started on a space below its length may wait beyond
    # the covered beats, which the space check allows; class 0 never waits
    stalls = source.stalls
    lines.append("TREADY low inside a packet: class 0 %d, class 1 %d cycles (cycle, class, "
                 "beat, space at the start, beats): %s"
                 % (stalls[0], stalls[1], source.stall_log[:8]))
    env.log.info(lines[-1])
    if stalls[0]:
        failures.append("TREADY low inside a class 0 packet in %d cycles" % stalls[0])
    write_measurement("space_source", lines)
    env.check()
    fail_on(failures)


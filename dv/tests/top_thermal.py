# =============================================================================
# top_thermal.py : regulation loop, drain latency and epoch flip cases
# =============================================================================

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

from mesh_env import MeshEnv, TestFailure
from sw_model.packets import KIND_DEST, KIND_LONG
from sw_model.regulation import Regulation
from sw_model.routing import MODE_THB, MODE_TRB, pack_coord
from sw_model.thermal import ThermalPlant
from top_ni import (
    REG_CTRL_STATUS,
    REG_IRQ_ENABLE,
    REG_IRQ_STATUS,
    REG_SAMPLE_PERIOD,
    REG_STATE,
    REG_TEMP_MAX,
    REG_THRESH,
    REG_THROTTLE_FLOOR,
)
from top_traffic import backlog, feed, uniform_dst, write_measurement

ROOT = 0
IRQ_THROTTLE = 1 << 3
IRQ_DRAIN_STALL = 1 << 4
STATUS_HELD = 1 << 7
STATUS_STALL = 1 << 8


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
def needs_thermal(env: MeshEnv) -> None:
    if not env.cfg.thermal_en:
        raise TestFailure("this test needs the THERMAL_EN = 1 build")


async def configure(env: MeshEnv, t_l: int, t_s: int, period: int) -> None:
    await env.apb_write(ROOT, REG_THRESH, t_l | t_s << 16)
    await env.apb_write(ROOT, REG_SAMPLE_PERIOD, period)


def drive_all(env: MeshEnv, code: int) -> None:
    env.set_temperatures([code] * env.num_nodes)


async def wait_word(env: MeshEnv, predicate, limit: int, what: str):
    for _ in range(limit):
        await RisingEdge(env.dut.clk_i)
        word = env.ctrl_word
        if word is not None and predicate(word):
            return env.cycle
    raise TestFailure("watchdog: %s not seen within %d cycles, state word %s"
                      % (what, limit, env.ctrl_word))


def event_cycle(env: MeshEnv, after: int, predicate):
    for cycle, old, new in env.ctrl_events:
        if cycle >= after and predicate(old, new):
            return cycle
    return None


def drain_bound(env: MeshEnv) -> int:
    return 2 * sum(env.mesh) + 4


def last_old_tail(env: MeshEnv, old_epoch: int, flip: int):
    """Latest tail delivery of a packet of the old epoch."""
    latest = None
    for packet in env.sb.packets.values():
        if packet.dropped or packet.tail_cycle is None:
            continue
        if packet.stamp is not None:
            old = packet.stamp[2] == old_epoch
        else:
            old = packet.accept_cycle is not None and packet.accept_cycle < flip
        if old and (latest is None or packet.tail_cycle > latest):
            latest = packet.tail_cycle
    return latest


# -----------------------------------------------------------------------------
# Drain latency
# -----------------------------------------------------------------------------
async def measure_flip(env: MeshEnv, hot: bool, mid: int, trigger: int, label: str,
                       during=None):
    """Forces one routing change by a hot or cool sample and measures its drain."""
    start = env.cycle
    before = env.ctrl_word
    drive_all(env, trigger)
    flip = await wait_word(env, lambda w: w.epoch != before.epoch, 4000, label + " flip")
    drive_all(env, mid)
    if during is not None:
        await during()
    drained = await wait_word(env, lambda w: w.drained, 20000, label + " drain")
    old_epoch = before.epoch
    tail = last_old_tail(env, old_epoch, flip)
    reference = max(flip, tail if tail is not None else flip)
    latency = drained - reference
    line = "%s: flip at %d, last old tail at %s, drained at %d, latency %d, bound %d" % (
        label, flip - start, None if tail is None else tail - start, drained - start, latency,
        drain_bound(env))
    env.log.info(line)
    return latency, line


@cocotb.test()
async def drain_latency(dut):
    env = MeshEnv(dut)
    needs_thermal(env)
    await env.start()
    mid, hot, cool = 300, 600, 100
    await configure(env, 500, 200, 16)
    drive_all(env, mid)
    await ClockCycles(dut.clk_i, 64)
    lines = []
    failures = []
    far = env.num_nodes - 1

    # Idle network at the flip
    latency, line = await measure_flip(env, True, mid, hot, "idle network")
    lines.append(line)
    if latency > drain_bound(env):
        failures.append(line)
    await ClockCycles(dut.clk_i, 40)

    # Last old-epoch ejection long after the flip
    feeders = [cocotb.start_soon(feed(env, k, 6, lambda n: far, 0, length=8))
               for k in range(env.num_nodes)]
    await ClockCycles(dut.clk_i, 30)
    latency, line = await measure_flip(env, True, mid, hot, "ejection after flip")
    lines.append(line)
    if latency > drain_bound(env):
        failures.append(line)
    for task in feeders:
        await task
    await env.wait_delivered(20000)

    # Last ejection at the far corner right after the flip: the root streams
    # to the far corner until the flip, so its last old packet is still on
    # the way when the flip happens
    stop = {"now": False}

    async def stream_to_far():
        source = env.sources[ROOT]
        source.queue_occupancy_limit_frames = 1
        while not stop["now"]:
            await env.send_wait(env.random_packet(ROOT, far, length=2))

    async def stop_stream():
        stop["now"] = True
        await streamer

    streamer = cocotb.start_soon(stream_to_far())
    await ClockCycles(dut.clk_i, 20)
    latency, line = await measure_flip(env, False, mid, cool, "far corner after flip",
                                       during=stop_stream)
    lines.append(line)
    if latency > drain_bound(env):
        failures.append(line)
    await env.wait_delivered(4000)

    write_measurement("drain_latency", lines)
    env.check()
    if failures:
        raise TestFailure("drain over the bound of %d cycles: %s"
                          % (drain_bound(env), "; ".join(failures)))


# -----------------------------------------------------------------------------
# Epoch flip corner cases
# -----------------------------------------------------------------------------
@cocotb.test()
async def flip_corners(dut):
    """A tail upstream at the flip, a change requested while the drain is
    pending, T_L then T_S crossed within one barrier round, and hot-region
    traffic to layer zero at L_th zero."""
    env = MeshEnv(dut)
    needs_thermal(env)
    await env.start()
    mz = env.mesh[2]
    mid, hot, cool = 300, 600, 100
    await configure(env, 500, 200, 16)
    drive_all(env, mid)
    await ClockCycles(dut.clk_i, 64)
    failures = []
    model = Regulation(mz)
    model.write_thresholds(500, 200)

    # Tail upstream at the flip: the source stops inside its packet
    src = env.num_nodes - 1
    source = env.sources[src]
    paused = env.random_packet(src, ROOT, length=8)
    source.pause = False
    env.send(paused)
    await ClockCycles(dut.clk_i, 3)
    source.pause = True
    start_epoch = env.ctrl_word.epoch

    # Hot sample: Tr_B to Th_B, the drain now waits for the paused tail
    drive_all(env, hot)
    await wait_word(env, lambda w: w.epoch != start_epoch, 4000, "first flip")
    model.sample(hot)
    drive_all(env, mid)

    # A second hot sample while unconfirmed stalls and throttles
    await ClockCycles(dut.clk_i, 40)
    drive_all(env, hot)
    await wait_word(env, lambda w: w.throttle, 4000, "throttle on drain stall")
    model.sample(hot)
    drive_all(env, mid)
    status = await env.apb_read(ROOT, REG_CTRL_STATUS)
    if not status & STATUS_STALL:
        failures.append("CTRL_STATUS 0x%08x without drain stall" % status)
    irq = await env.apb_read(ROOT, REG_IRQ_STATUS)
    if not irq & IRQ_DRAIN_STALL:
        failures.append("IRQ_STATUS 0x%08x without DRAIN_STALL" % irq)
    if env.ctrl_word.drained:
        failures.append("drained while a packet of the old epoch is paused upstream")

    # A cool sample in the same barrier round is held
    await ClockCycles(dut.clk_i, 40)
    drive_all(env, cool)
    await wait_word(env, lambda w: not w.throttle, 4000, "throttle off")
    model.sample(cool)
    drive_all(env, mid)
    status = await env.apb_read(ROOT, REG_CTRL_STATUS)
    if not status & STATUS_HELD:
        failures.append("CTRL_STATUS 0x%08x without the held change" % status)
    held_word = env.ctrl_word
    if (held_word.mode, held_word.lth) != (MODE_THB, mz - 1):
        failures.append("routing changed while the drain was pending: %s" % (held_word,))

    # Releasing the tail confirms the drain and applies the held change next
    source.pause = False
    confirm = await wait_word(env, lambda w: w.drained, 20000, "confirmation")
    applied = await wait_word(env, lambda w: w.epoch != held_word.epoch, 100,
                              "held change applied")
    model.confirm()
    model.apply_held()
    if applied != confirm + 1:
        failures.append("held change applied %d cycles after confirmation" % (applied - confirm))
    word = env.ctrl_word
    if (word.mode, word.lth) != model.routing():
        failures.append("held change gave %s, model %s" % ((word.mode, word.lth),
                                                            model.routing()))
    if paused.stamp is not None and paused.stamp[2] != start_epoch:
        failures.append("paused packet stamped epoch %d, flip came after its head"
                        % paused.stamp[2])
    await env.wait_delivered(4000)

    # Hot-region traffic to layer zero at L_th zero
    await wait_word(env, lambda w: w.drained, 20000, "drain before escalation")
    for _ in range(mz + 1):
        if (env.ctrl_word.mode, env.ctrl_word.lth) == (MODE_THB, 0):
            break
        before = env.ctrl_word.epoch
        drive_all(env, hot)
        await wait_word(env, lambda w: w.epoch != before, 4000, "escalation")
        drive_all(env, mid)
        await wait_word(env, lambda w: w.drained, 20000, "drain after escalation")
    if (env.ctrl_word.mode, env.ctrl_word.lth) != (MODE_THB, 0):
        failures.append("did not reach Th_B with L_th 0: %s" % (env.ctrl_word,))
    await ClockCycles(dut.clk_i, 40)
    top = [k for k in range(env.num_nodes) if env.coord(k).z == mz - 1]
    bottom = [k for k in range(env.num_nodes) if env.coord(k).z == 0]
    for src in top + bottom:
        for _ in range(4):
            env.send(env.random_packet(src, env.rng.choice(bottom + top)))
    await env.wait_delivered(8000)
    stamped = [p for p in env.sb.packets.values() if p.stamp and p.stamp[:2] == (MODE_THB, 0)]
    if not stamped:
        failures.append("no packet was seen stamped Th_B with L_th 0")

    env.check()
    if failures:
        raise TestFailure("; ".join(failures))


# -----------------------------------------------------------------------------
# Regulation loop with the thermal plant
# -----------------------------------------------------------------------------
@cocotb.test()
async def thermal_loop(dut):
    env = MeshEnv(dut)
    needs_thermal(env)
    await env.start()
    period = 32
    plant = ThermalPlant(env.mesh, tau=200.0)
    idle = max(plant.codes())
    busy_plant = ThermalPlant(env.mesh)
    busy_plant.set_activity([1.5] * env.num_nodes)
    busy_plant.temp = busy_plant.steady_state()
    busy = busy_plant.max_code()
    t_l = idle + (busy - idle) * 35 // 100
    t_s = idle + (busy - idle) * 15 // 100
    await configure(env, t_l, t_s, 64)
    stop = {"now": False}
    history = []

    async def record():
        while not stop["now"]:
            await RisingEdge(dut.clk_i)
            history.append((env.cycle, plant.max_code()))

    loop = cocotb.start_soon(env.thermal_loop(plant, period, stop))
    recorder = cocotb.start_soon(record())

    # Heat with traffic, then let the mesh cool
    env.set_sink_backpressure(0.0)
    feeders = [cocotb.start_soon(feed(env, k, 150, uniform_dst(env), 0))
               for k in range(env.num_nodes)]
    for task in feeders:
        await task
    await env.wait_delivered(40000)
    await ClockCycles(dut.clk_i, 3000)
    stop["now"] = True
    await loop
    await recorder

    modes = [(new.mode, new.lth) for _, _, new in env.ctrl_events]
    line = "idle code %d busy code %d T_L %d T_S %d, states %s" % (idle, busy, t_l, t_s, modes)
    env.log.info(line)
    write_measurement("thermal_loop", [line])
    failures = []
    if not any(mode == MODE_THB for mode, _ in modes):
        failures.append("the loop never left Tr_B")
    if env.ctrl_word.mode != MODE_TRB:
        failures.append("the loop did not return to Tr_B after cooling: %s" % (env.ctrl_word,))

    # Each routing change follows a sample above T_L or below T_S taken since
    # the previous change, allowing for the sample period and the tree
    previous = 0
    for cycle, old, new in env.ctrl_events:
        if (old.mode, old.lth) == (new.mode, new.lth):
            continue
        codes = [code for when, code in history if previous - 64 <= when <= cycle]
        previous = cycle
        escalation = new.mode == MODE_THB and (old.mode == MODE_TRB or new.lth < old.lth)
        if escalation and not any(code > t_l for code in codes):
            failures.append("escalation at cycle %d without a sample above T_L" % cycle)
        if not escalation and not any(code < t_s for code in codes):
            failures.append("relaxation at cycle %d without a sample below T_S" % cycle)
    env.check()
    if failures:
        raise TestFailure("; ".join(failures))


# -----------------------------------------------------------------------------
# Throttle at the injection floor
# -----------------------------------------------------------------------------
@cocotb.test()
async def throttle(dut):
    """At Th_B with L_th 0 a hot sample sets the throttle; a hot node then
    injects at most n * floor + 16 flits in 256 * n cycles and never stops,
    while a cool node injects freely."""
    env = MeshEnv(dut)
    needs_thermal(env)
    await env.start()
    mz = env.mesh[2]
    mid, hot, cool = 300, 600, 100
    floor = 16
    await configure(env, 500, 200, 16)
    await env.apb_write(ROOT, REG_THROTTLE_FLOOR, floor)
    drive_all(env, mid)
    await ClockCycles(env.dut.clk_i, 64)
    failures = []

    # Escalate to Th_B with L_th 0, then one more hot sample
    for _ in range(mz + 1):
        before = env.ctrl_word.epoch
        drive_all(env, hot)
        await wait_word(env, lambda w: w.epoch != before, 4000, "escalation")
        drive_all(env, mid)
        await wait_word(env, lambda w: w.drained, 20000, "drain")
        if (env.ctrl_word.mode, env.ctrl_word.lth) == (MODE_THB, 0):
            break
    hot_node = env.num_nodes - 1
    free_node = ROOT
    codes = [mid] * env.num_nodes
    codes[hot_node] = hot
    env.set_temperatures(codes)
    await wait_word(env, lambda w: w.throttle, 4000, "throttle flag")
    await ClockCycles(env.dut.clk_i, 64)
    for k in (hot_node, free_node):
        irq = await env.apb_read(k, REG_IRQ_STATUS)
        if not irq & IRQ_THROTTLE:
            failures.append("node %d IRQ_STATUS 0x%08x without THROTTLE" % (k, irq))
        state = await env.apb_read(k, REG_STATE)
        if bool(state >> 8 & 1) != (k == hot_node):
            failures.append("node %d STATE 0x%08x local throttle bit wrong" % (k, state))

    # Both nodes offer a backlog; count accepted beats
    stop = {"now": False}

    async def backlog(node, dst):
        source = env.sources[node]
        source.queue_occupancy_limit_frames = 2
        while not stop["now"]:
            await env.send_wait(env.random_packet(node, dst, length=4))

    accepted = {hot_node: 0, free_node: 0}

    async def count():
        edge = RisingEdge(env.dut.clk_i)
        while not stop["now"]:
            await edge
            fire = int(env.dut.mon_in_fire.value)
            for node in accepted:
                accepted[node] += fire >> node & 1

    tasks = [cocotb.start_soon(backlog(hot_node, free_node)),
             cocotb.start_soon(backlog(free_node, hot_node)),
             cocotb.start_soon(count())]
    windows = 4
    await ClockCycles(env.dut.clk_i, 256 * windows)
    stop["now"] = True
    for task in tasks:
        await task
    limit = windows * floor + 16
    line = "floor %d: hot node %d flits, cool node %d flits in %d cycles, limit %d" % (
        floor, accepted[hot_node], accepted[free_node], 256 * windows, limit)
    env.log.info(line)
    write_measurement("throttle", [line])
    if accepted[hot_node] > limit:
        failures.append("hot node injected %d flits, limit %d" % (accepted[hot_node], limit))
    if accepted[hot_node] == 0:
        failures.append("hot node was stopped")
    if accepted[free_node] <= limit:
        failures.append("cool node limited to %d flits" % accepted[free_node])

    # A cool sample clears the throttle
    drive_all(env, cool)
    await wait_word(env, lambda w: not w.throttle, 4000, "throttle cleared")
    drive_all(env, mid)
    await env.wait_delivered(20000)
    env.check()
    if failures:
        raise TestFailure("; ".join(failures))


# -----------------------------------------------------------------------------
# Temperature filter and maximum
# -----------------------------------------------------------------------------
@cocotb.test()
async def temperature(dut):
    """Stable codes reach STATE within five cycles, a code that changes every
    cycle is never taken, and the root's TEMP_MAX is the maximum of all."""
    env = MeshEnv(dut)
    needs_thermal(env)
    await env.start()
    failures = []
    codes = [(37 * k + 101) % 0x3FF for k in range(env.num_nodes)]
    env.set_temperatures(codes)
    await ClockCycles(dut.clk_i, 5)
    await RisingEdge(dut.clk_i)
    for k in range(env.num_nodes):
        state = await env.apb_read(k, REG_STATE)
        if state >> 16 & 0x3FF != codes[k]:
            failures.append("node %d STATE code 0x%03x, driven 0x%03x"
                            % (k, state >> 16 & 0x3FF, codes[k]))
    await ClockCycles(dut.clk_i, 4 * sum(env.mesh))
    top = await env.apb_read(ROOT, REG_TEMP_MAX)
    if top != max(codes):
        failures.append("TEMP_MAX 0x%03x, maximum driven 0x%03x" % (top, max(codes)))

    # Toggling every cycle never gives two equal samples
    node = env.num_nodes - 1
    stop = {"now": False}

    async def toggle():
        value = 0
        while not stop["now"]:
            dut.g_tb[node].temp_code.value = 0x155 if value else 0x2AA
            value ^= 1
            await RisingEdge(dut.clk_i)

    task = cocotb.start_soon(toggle())
    for _ in range(6):
        state = await env.apb_read(node, REG_STATE)
        if state >> 16 & 0x3FF != codes[node]:
            failures.append("torn code 0x%03x taken" % (state >> 16 & 0x3FF))
            break
    stop["now"] = True
    await task
    dut.g_tb[node].temp_code.value = 0x2AA
    await ClockCycles(dut.clk_i, 6)
    state = await env.apb_read(node, REG_STATE)
    if state >> 16 & 0x3FF != 0x2AA:
        failures.append("stable code 0x2aa not in use after five cycles: 0x%03x"
                        % (state >> 16 & 0x3FF))
    env.check()
    if failures:
        raise TestFailure("; ".join(failures))


# -----------------------------------------------------------------------------
# Adoption while the NI drops beats
# -----------------------------------------------------------------------------
@cocotb.test()
async def drain_while_dropping(dut):
    """An NI that drops the beats of an over-long packet after its tail, or of
    a packet with a bad destination whose source has paused, must adopt a
    flip and let the drain finish within the bound."""
    env = MeshEnv(dut)
    needs_thermal(env)
    await env.start()
    mid, hot = 300, 600
    await configure(env, 500, 200, 16)
    drive_all(env, mid)
    # The first sample after reset comes after the reset sample period
    await ClockCycles(dut.clk_i, 1100)
    node = env.num_nodes - 1
    lines = []
    failures = []

    # Over-long packet of 240 beats, sent at about one beat in three cycles
    source = env.sources[node]
    source.set_pause_generator(bool_cycle([True, True, False]))
    first = env.node_accepted[node]
    packet = env.random_packet(node, 0, length=240, kind=KIND_LONG)
    env.send(packet)
    for _ in range(2000):
        await RisingEdge(dut.clk_i)
        if packet.tail_cycle is not None:
            break
    if packet.tail_cycle is None:
        raise TestFailure("watchdog: the cut over-long packet was not delivered")
    latency, line = await measure_flip(env, True, mid, hot, "over-long packet dropping")
    dropping = not source.idle()
    line += ", beats accepted at the drain %d of 240" % (env.node_accepted[node] - first)
    lines.append(line)
    if not dropping:
        failures.append("the over-long packet ended before the drain: " + line)
    if latency > drain_bound(env):
        failures.append(line)
    source.clear_pause_generator()
    source.pause = False
    await env.wait_delivered(4000)
    while not source.idle():
        await RisingEdge(dut.clk_i)

    # Packet with a bad destination, its source paused after three beats
    first = env.node_accepted[node]
    mx, my, mz = env.mesh
    outside = pack_coord((0, 0, mz)) if mz < 4 else pack_coord((mx, 0, 0))
    packet = env.factory.make(env.coord(node), env.coord(0), 0, 12, KIND_DEST, outside)
    env.send(packet)
    for _ in range(200):
        await RisingEdge(dut.clk_i)
        if env.node_accepted[node] - first >= 3:
            source.pause = True
            break
    if not source.pause:
        raise TestFailure("watchdog: bad-destination packet was not accepted")
    latency, line = await measure_flip(env, True, mid, hot, "bad destination paused")
    line += ", beats accepted at the drain %d of 12" % (env.node_accepted[node] - first)
    lines.append(line)
    if source.idle():
        failures.append("the paused packet ended before the drain: " + line)
    if latency > drain_bound(env):
        failures.append(line)
    source.pause = False
    while not source.idle():
        await RisingEdge(dut.clk_i)
    await env.wait_delivered(4000)

    write_measurement("drain_while_dropping", lines)
    env.check()
    if failures:
        raise TestFailure("; ".join(failures))


def bool_cycle(pattern):
    while True:
        yield from pattern


# -----------------------------------------------------------------------------
# Reset during a pending drain and with the throttle engaged
# -----------------------------------------------------------------------------
@cocotb.test()
async def reset_thermal(dut):
    """A reset in mid-traffic while a drain is pending, and again while the
    throttle is engaged, returns the controller and every node to the reset
    state, and traffic after it is delivered."""
    env = MeshEnv(dut)
    needs_thermal(env)
    await env.start()
    mz = env.mesh[2]
    mid, hot = 300, 600
    reset_status = (mz << 1) | (1 << 5)
    problems = []

    async def after_reset(label):
        lost = env.forget_traffic()
        await env.release_reset()
        status = await env.apb_read(ROOT, REG_CTRL_STATUS)
        if status & 0x7F != reset_status:
            problems.append("%s: CTRL_STATUS 0x%x after reset, expected 0x%x"
                            % (label, status, reset_status))
        thresh = await env.apb_read(ROOT, REG_THRESH)
        if thresh != 0x3FF:
            problems.append("%s: THRESH 0x%x after reset" % (label, thresh))
        word = env.ctrl_word
        if word is None or word.throttle or word.epoch or not word.drained or word.mode != MODE_TRB:
            problems.append("%s: state word %s after reset" % (label, word))
        env.log.info("%s: reset dropped %d packets", label, lost)
        feeders = [cocotb.start_soon(feed(env, k, 6, uniform_dst(env), 3))
                   for k in range(env.num_nodes)]
        for task in feeders:
            await task
        await env.wait_delivered(20000)

    # Drain pending: a source paused inside its packet holds the old set busy
    await configure(env, 500, 200, 16)
    drive_all(env, mid)
    await ClockCycles(dut.clk_i, 1100)
    feeders = [cocotb.start_soon(feed(env, k, 40, uniform_dst(env), 2))
               for k in range(env.num_nodes - 1)]
    src = env.num_nodes - 1
    source = env.sources[src]
    env.send(env.random_packet(src, ROOT, length=8))
    await ClockCycles(dut.clk_i, 3)
    source.pause = True
    before = env.ctrl_word
    drive_all(env, hot)
    await wait_word(env, lambda w: w.epoch != before.epoch, 4000, "flip")
    drive_all(env, mid)
    await ClockCycles(dut.clk_i, 40)
    if env.ctrl_word.drained:
        problems.append("drained while a paused packet of the old epoch was upstream")
    for task in feeders:
        task.cancel()
    await env.assert_reset(4)
    source.pause = False
    await after_reset("pending drain")

    # Throttle engaged: hot samples walk L_th down to 0, the next one throttles
    await configure(env, 500, 200, 16)
    drive_all(env, hot)
    feeders = [cocotb.start_soon(feed(env, k, 200, uniform_dst(env), 2))
               for k in range(env.num_nodes)]
    await wait_word(env, lambda w: w.throttle, 20000, "throttle")
    await ClockCycles(dut.clk_i, 50)
    for task in feeders:
        task.cancel()
    await env.assert_reset(4)
    drive_all(env, mid)
    await after_reset("throttle engaged")
    local = await env.apb_read(src, REG_STATE)
    if local & (1 << 8):
        problems.append("local throttle still active after reset")

    env.check()
    if problems:
        raise TestFailure("; ".join(problems))


# -----------------------------------------------------------------------------
# Drain held by a blocked destination
# -----------------------------------------------------------------------------
@cocotb.test()
async def drain_backpressure(dut):
    """Old-epoch flits held by a destination whose TREADY is low: first one
    packet whose tail waits in the egress output stage, then a backed-up path
    with an over-long packet still inside the far NI at the flip. Drained must
    stay low until they are delivered, and then follow within the bound."""
    env = MeshEnv(dut)
    needs_thermal(env)
    await env.start()
    mid, hot, cool = 300, 600, 100
    await configure(env, 500, 200, 16)
    drive_all(env, mid)
    await ClockCycles(dut.clk_i, 1100)
    far = env.num_nodes - 1
    sink = env.sinks[ROOT]
    lines = []
    failures = []

    async def hold_then_release(cycles):
        await ClockCycles(dut.clk_i, cycles)
        if env.ctrl_word.drained:
            failures.append("drained while the destination still held old flits")
        sink.pause = False

    # One packet whose tail waits in the root's egress output stage
    sink.pause = True
    env.send(env.random_packet(far, ROOT, length=4, msg_class=0))
    await ClockCycles(dut.clk_i, 60)
    latency, line = await measure_flip(env, True, mid, hot, "tail in the output stage",
                                       during=lambda: hold_then_release(200))
    lines.append(line)
    if latency > drain_bound(env):
        failures.append(line)
    await env.wait_delivered(4000)

    # The path to the root backs up into the far NI, which holds an
    # over-long packet at the flip
    sink.pause = True
    for _ in range(6):
        env.send(env.random_packet(far, ROOT, length=8, msg_class=1))
    env.send(env.random_packet(far, ROOT, length=20, msg_class=1, kind=KIND_LONG))
    await ClockCycles(dut.clk_i, 200)
    latency, line = await measure_flip(env, False, mid, cool, "over-long packet in the far NI",
                                       during=lambda: hold_then_release(300))
    lines.append(line)
    if latency > drain_bound(env):
        failures.append(line)
    await env.wait_delivered(8000)

    write_measurement("drain_backpressure", lines)
    env.check()
    if failures:
        raise TestFailure("; ".join(failures))


# -----------------------------------------------------------------------------
# Injection across a flip
# -----------------------------------------------------------------------------
@cocotb.test()
async def flip_no_stall(dut):
    """A source streaming back-to-back packets sees TREADY high in every
    cycle around a routing change in either direction."""
    env = MeshEnv(dut)
    needs_thermal(env)
    await env.start()
    mid, hot, cool = 300, 600, 100
    await configure(env, 500, 200, 16)
    drive_all(env, mid)
    await ClockCycles(dut.clk_i, 1100)
    node = dut.g_tb[ROOT]
    stop = {"now": False}
    window = {"cycles": 0, "stalls": 0, "open": False}

    async def watch():
        edge = RisingEdge(dut.clk_i)
        while not stop["now"]:
            await edge
            if window["open"] and int(node.s_axis_tvalid.value):
                window["cycles"] += 1
                if not int(node.s_axis_tready.value):
                    window["stalls"] += 1

    streamer = cocotb.start_soon(backlog(env, ROOT, stop, lambda node: 1, length=4, msg_class=0))
    watcher = cocotb.start_soon(watch())
    await ClockCycles(dut.clk_i, 100)
    lines = []
    for label, trigger in (("Tr_B to Th_B", hot), ("Th_B to Th_B, L_th = MZ", cool),
                           ("Th_B to Tr_B", cool)):
        window.update(cycles=0, stalls=0, open=True)
        before = env.ctrl_word
        drive_all(env, trigger)
        await wait_word(env, lambda w: w.epoch != before.epoch, 4000, label + " flip")
        drive_all(env, mid)
        await wait_word(env, lambda w: w.drained, 4000, label + " drain")
        await ClockCycles(dut.clk_i, 100)
        window["open"] = False
        lines.append("%s: %d cycles with TVALID, %d without TREADY"
                     % (label, window["cycles"], window["stalls"]))
        env.log.info(lines[-1])
    stop["now"] = True
    await streamer
    watcher.cancel()
    await env.wait_delivered(4000)
    write_measurement("flip_no_stall", lines)
    env.check()
    stalls = [line for line in lines if not line.endswith(" 0 without TREADY")]
    if stalls:
        raise TestFailure("injection stalled across a flip: " + "; ".join(stalls))


# -----------------------------------------------------------------------------
# Closed loop that routing alone cannot cool
# -----------------------------------------------------------------------------
@cocotb.test()
async def thermal_throttle_loop(dut):
    """The plant is driven by the link traffic with T_L just above the idle
    code, so routing cannot cool the mesh. The controller walks L_th down to 0
    and throttles, THROTTLE is raised, the hottest node keeps injecting but at
    no more than the floor allows, and after the load stops the loop pops back
    to Tr_B with the throttle off. The throttle may also engage earlier through
    the drain-stall row, when a hot sample meets a change still unconfirmed."""
    env = MeshEnv(dut)
    needs_thermal(env)
    await env.start()
    plant = ThermalPlant(env.mesh, tau=200.0)
    idle = max(plant.codes())
    busy_plant = ThermalPlant(env.mesh)
    busy_plant.set_activity([1.5] * env.num_nodes)
    busy_plant.temp = busy_plant.steady_state()
    busy = busy_plant.max_code()
    t_l = idle + max(2, (busy - idle) * 6 // 100)
    t_s = idle + 1
    floor = 16
    await configure(env, t_l, t_s, 64)
    await env.apb_write(ROOT, REG_THROTTLE_FLOOR, floor)
    await env.apb_write(ROOT, REG_IRQ_ENABLE, IRQ_THROTTLE | IRQ_DRAIN_STALL)
    stop = {"now": False}
    loop = cocotb.start_soon(env.thermal_loop(plant, 32, stop))

    # Every node keeps a backlog of packets
    unload = {"now": False}
    feeders = [cocotb.start_soon(backlog(env, k, unload, lambda n: (n + 1) % env.num_nodes,
                                         length=4))
               for k in range(env.num_nodes)]
    throttle_on = await wait_word(env, lambda w: w.throttle, 60000,
                                  "throttle from the closed loop")
    failures = []
    word = env.ctrl_word
    status = await env.apb_read(ROOT, REG_CTRL_STATUS)
    irq = await env.apb_read(ROOT, REG_IRQ_STATUS)
    if not irq & IRQ_THROTTLE:
        failures.append("IRQ_STATUS 0x%08x without THROTTLE" % irq)
    if int(dut.g_tb[ROOT].irq.value) != 1:
        failures.append("irq_o low with THROTTLE set and enabled")
    stall_line = "no drain stall"

    # Throttle through the drain-stall row
    if not word.drained:
        sampled = status >> 16 & 0x3FF
        if not status & STATUS_STALL:
            failures.append("throttle with the change unconfirmed, CTRL_STATUS 0x%08x "
                            "without drain stall" % status)
        if not irq & IRQ_DRAIN_STALL:
            failures.append("throttle with the change unconfirmed, IRQ_STATUS 0x%08x "
                            "without DRAIN_STALL" % irq)
        if sampled <= t_l:
            failures.append("drain stall on a sampled maximum of %d, T_L %d" % (sampled, t_l))

        # The pending drain still meets the bound of its last old tail
        flip = max(cycle for cycle, old, new in env.ctrl_events
                   if cycle <= throttle_on and new.epoch != old.epoch)
        drained = await wait_word(env, lambda w: w.drained, 60000, "drain after the stall")
        tail = last_old_tail(env, word.epoch ^ 1, flip)
        latency = drained - max(flip, tail if tail is not None else flip)
        stall_line = ("drain stall at %s: flip at %d, throttle at %d, last old tail at %s, "
                      "drained at %d, latency %d, bound %d"
                      % ((word.mode, word.lth), flip, throttle_on, tail, drained, latency,
                         drain_bound(env)))
        env.log.info(stall_line)
        if latency > drain_bound(env):
            failures.append("drain after the stall took %d cycles, bound %d"
                            % (latency, drain_bound(env)))
    elif (word.mode, word.lth) != (MODE_THB, 0):
        failures.append("throttle engaged at %s, neither at Th_B with L_th 0 nor with a "
                        "change unconfirmed" % (word,))

    # The loop still reaches Th_B with L_th 0 under the throttle
    await wait_word(env, lambda w: (w.mode, w.lth) == (MODE_THB, 0) and w.throttle, 60000,
                    "Th_B with L_th 0 and the throttle on")
    end_word = env.ctrl_word

    # Injection of the hottest node while the throttle holds
    codes = plant.codes()
    hottest = max(range(env.num_nodes), key=lambda k: codes[k])
    accepted = {"flits": 0, "hot_cycles": 0}
    windows = 4
    first = env.node_accepted[hottest]
    edge = RisingEdge(env.dut.clk_i)
    for _ in range(256 * windows):
        await edge
        if plant.codes()[hottest] > t_l and env.ctrl_word.throttle:
            accepted["hot_cycles"] += 1
    accepted["flits"] = env.node_accepted[hottest] - first
    limit = windows * floor + 16
    line = ("idle code %d busy code %d T_L %d T_S %d; throttle at %s, end state %s; node %d "
            "injected %d flits in %d cycles (%d of them hot and throttled), limit %d"
            % (idle, busy, t_l, t_s, word, end_word, hottest, accepted["flits"],
               256 * windows, accepted["hot_cycles"], limit))
    env.log.info(line)
    if accepted["hot_cycles"] == 256 * windows and accepted["flits"] > limit:
        failures.append("hottest node injected %d flits, limit %d" % (accepted["flits"], limit))
    if accepted["flits"] == 0:
        failures.append("hottest node was stopped")

    # Stop the load and let the mesh cool
    unload["now"] = True
    for task in feeders:
        await task
    await env.wait_delivered(40000)
    await wait_word(env, lambda w: w.mode == MODE_TRB and not w.throttle, 60000,
                    "return to Tr_B")
    stop["now"] = True
    await loop
    status = await env.apb_read(ROOT, REG_CTRL_STATUS)
    if status & STATUS_STALL:
        failures.append("CTRL_STATUS 0x%08x keeps drain stall after a sample below T_S"
                        % status)
    write_measurement("thermal_throttle_loop", [line, stall_line])
    env.check()
    if failures:
        raise TestFailure("; ".join(failures))

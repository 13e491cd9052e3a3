# =============================================================================
# perf_monitor.py : where router and NI bandwidth is lost
# =============================================================================

import time
from typing import Dict, List, Optional

import cocotb
from cocotb.triggers import RisingEdge

from sw_model.routing import NUM_DIRS

NUM_PORTS = 7
PORT_W = 3
CREDIT_W = 4
CREDIT_MASK = (1 << CREDIT_W) - 1
PORT_LOCAL = 6

# Class buffers of the receivers and the sending rule
CLASS_SLOTS = 10
GUARANTEED_SLOTS = 2
VC_SLOTS = 8

# Selection tie order: Down, East, West, North, South, Up, Local
TIE_RANK = (1, 2, 3, 4, 5, 0, 6)

# -----------------------------------------------------------------------------
# Loss bins of an idle output, highest precedence first
# -----------------------------------------------------------------------------
SPEC_DROP = 7
LOST_SWITCH = 6
STAGE_A = 5
LOST_VA = 4
SELECTED_OTHER = 3
NO_CREDIT = 2
VC_OWNED = 1
NO_SELECTION = 0

BIN_NAMES = {
    SPEC_DROP:      "speculative winner dropped (VC grant failed)",
    LOST_SWITCH:    "lost the switch to another input",
    STAGE_A:        "stage A picked another VC of the input",
    LOST_VA:        "lost VC allocation",
    SELECTED_OTHER: "head had selected another output",
    NO_CREDIT:      "no credit (free count zero)",
    VC_OWNED:       "output VC owned by another packet",
    NO_SELECTION:   "no selection yet (output became eligible)",
}
BIN_ORDER = sorted(BIN_NAMES, reverse=True)

# Output groups of the tables
GROUPS = (("E/W", (0, 1)), ("N/S", (2, 3)), ("U/D", (4, 5)), ("Local", (6,)))

# Internal nets, by name below each router, allocator and NI ingress
ROUTER_NETS = ("vc_valid", "vc_owns", "vc_out_port", "cand_keep_mask", "sel_valid",
               "sel_port", "sel_free", "va_grant", "out_grant", "out_free", "out_credits")
ALLOC_NETS = ("in_pick", "out_pick")
INGRESS_NETS = ("state_q", "beat_valid_q", "credit_ok", "start_ok_i")

INGRESS_IDLE = 0
INGRESS_SEND = 1

READY_BINS = ("no credit, inside a packet", "no credit, previous tail held",
              "throttle", "other")

STARVED_FULL = "downstream buffer holds all the rule allows"
STARVED_FLIGHT = "credit or flit in flight"
STARVED_LOCAL = "local output (NI egress)"


class MonitorError(AssertionError):
    pass


def find_net(scope, path: str, name: str):
    """Handle of a named net; a missing net stops the test."""
    try:
        handle = getattr(scope, name)
    except AttributeError:
        handle = None
    if handle is None:
        raise MonitorError("performance monitor: net %s.%s not found; the RTL changed and "
                           "perf_monitor.py must follow it" % (path, name))
    return handle


def read(handle, what: str) -> int:
    try:
        return int(handle.value)
    except ValueError:
        raise MonitorError("performance monitor: %s is unknown inside the window" % what)


def bits_of(value: int):
    index = 0
    while value:
        if value & 1:
            yield index
        value >>= 1
        index += 1


# -----------------------------------------------------------------------------
# Monitor
# -----------------------------------------------------------------------------
class PerfMonitor:
    """Classifies every idle router output and every low TREADY of the NIs
    during the windows that a test opens with start() and stop()."""

    def __init__(self, env):
        self.env = env
        self.dut = env.dut
        self.mesh = env.mesh
        self.num_nodes = env.num_nodes
        self._find_nets()
        self.num_vcs = len(self.routers[0]["vc_valid"]) // NUM_PORTS
        self.connected = [self._connected_outputs(k) for k in range(self.num_nodes)]
        mx, my, _ = self.mesh
        self.neighbor_step = (1, -1, mx, -mx, mx * my, -mx * my)
        self._counts = {}
        self._task = None
        self._open = False
        self.clear()

    # -------------------------------------------------------------------------
    # Net lookup
    # -------------------------------------------------------------------------
    def _find_nets(self) -> None:
        mesh = find_net(self.dut, "sw_mesh_tb", "u_mesh")
        nodes = find_net(mesh, "u_mesh", "g_node")
        self.routers = []
        self.ingress = []
        for k in range(self.num_nodes):
            path = "u_mesh.g_node[%d].u_node" % k
            node = find_net(nodes[k], "u_mesh.g_node[%d]" % k, "u_node")
            router = find_net(node, path, "u_router")
            alloc = find_net(router, path + ".u_router", "u_sw_alloc")
            nets = {name: find_net(router, path + ".u_router", name) for name in ROUTER_NETS}
            for name in ALLOC_NETS:
                nets[name] = find_net(alloc, path + ".u_router.u_sw_alloc", name)
            self.routers.append(nets)
            ni = find_net(node, path, "u_ni")
            ingress = find_net(ni, path + ".u_ni", "u_ingress")
            self.ingress.append({name: find_net(ingress, path + ".u_ni.u_ingress", name)
                                 for name in INGRESS_NETS})
        self.tvalid = find_net(self.dut, "sw_mesh_tb", "mesh_s_axis_tvalid")
        self.tready = find_net(self.dut, "sw_mesh_tb", "mesh_s_axis_tready")

    def _connected_outputs(self, k: int) -> List[int]:
        mx, my, mz = self.mesh
        x, y, z = self.env.coord(k)
        present = (x + 1 < mx, x > 0, y + 1 < my, y > 0, z + 1 < mz, z > 0, True)
        return [o for o in range(NUM_PORTS) if present[o]]

    # -------------------------------------------------------------------------
    # Window
    # -------------------------------------------------------------------------
    def clear(self) -> None:
        self.cycles = 0
        self.output_cycles = [0] * NUM_PORTS
        self.busy = [0] * NUM_PORTS
        self.idle_no_demand = [0] * NUM_PORTS
        self.bins = {b: [0] * NUM_PORTS for b in BIN_NAMES}
        self.candidates = {b: 0 for b in BIN_NAMES}
        self.stage_a_elsewhere = 0
        self.stage_a_nowhere = 0
        self.selections = 0
        self.adaptive = 0
        self.ties = 0
        self.mismatches = 0
        self.inconsistent = 0
        self.cpu_seconds = 0.0
        self.starved = {STARVED_FULL: 0, STARVED_FLIGHT: 0, STARVED_LOCAL: 0}
        self.ready_low = {name: [0, 0] for name in READY_BINS}
        self.ready_cycles = 0
        self.valid_low = 0
        self.valid_low_ready = 0
        self.node_valid_low = [0] * self.num_nodes
        self._previous: List[Optional[tuple]] = [None] * self.num_nodes
        self._link_start = list(self.env.link_flits)
        self._accept_start = list(self.env.node_accepted)
        self._link_end = None
        self._accept_end = None
        self._delivered = [self.env.flits_delivered, None]

    def start(self) -> None:
        self.clear()
        self._open = True
        self._task = cocotb.start_soon(self._sample())

    def stop(self) -> None:
        self._open = False
        self._link_end = list(self.env.link_flits)
        self._accept_end = list(self.env.node_accepted)
        self._delivered[1] = self.env.flits_delivered
        if self._task is not None:
            self._task.cancel()
            self._task = None

    async def _sample(self) -> None:
        edge = RisingEdge(self.dut.clk_i)
        while self._open:
            await edge
            if not self._open or self.env.in_reset:
                continue
            self.cycles += 1
            began = time.process_time()
            for k in range(self.num_nodes):
                self._sample_router(k)
            self._sample_ingress()
            self.cpu_seconds += time.process_time() - began

    # -------------------------------------------------------------------------
    # Router outputs
    # -------------------------------------------------------------------------
    def _sample_router(self, k: int) -> None:
        nets = self.routers[k]
        nv = self.num_vcs
        connected = self.connected[k]
        out_grant = read(nets["out_grant"], "out_grant of node %d" % k)
        valid = read(nets["vc_valid"], "vc_valid of node %d" % k)
        credits = read(nets["out_credits"], "out_credits of node %d" % k)
        sel_free = read(nets["sel_free"], "sel_free of node %d" % k)
        previous = self._previous[k]
        self._previous[k] = (credits, sel_free)

        for o in connected:
            self.output_cycles[o] += 1
            if out_grant >> o & 1:
                self.busy[o] += 1
        if not valid:
            for o in connected:
                if not out_grant >> o & 1:
                    self.idle_no_demand[o] += 1
            return

        def value(name):
            return read(nets[name], "%s of node %d" % (name, k))

        owns = value("vc_owns")
        out_port = value("vc_out_port")
        masks = value("cand_keep_mask")
        sel_valid = value("sel_valid")
        sel_port = value("sel_port")
        va_grant = value("va_grant")
        out_free = value("out_free")
        in_pick = value("in_pick")
        out_pick = value("out_pick")

        # Inputs whose stage A pick won some output
        in_won = 0
        for o in bits_of(out_grant):
            in_won |= (out_pick >> (o * NUM_PORTS)) & 0x7F

        # Selection of the heads granted a VC now, from the previous cycle's view
        if previous is not None and va_grant:
            self._check_selection(va_grant, masks, sel_port, previous)

        best: Dict[int, int] = {}
        starved: Dict[int, List[int]] = {}
        for index in bits_of(valid):
            p, v = divmod(index, nv)
            picked = in_pick >> index & 1
            if owns >> index & 1:
                o = out_port >> (index * PORT_W) & 0x7
                if out_grant >> o & 1:
                    continue
                if credits >> ((o * nv + v) * CREDIT_W) & CREDIT_MASK == 0:
                    reason = NO_CREDIT
                    starved.setdefault(o, []).append(v)
                elif not picked:
                    reason = STAGE_A
                else:
                    reason = self._switch_reason(out_pick, o, p)
                self._candidate(best, o, reason, in_won, p)
                continue

            mask = masks >> (index * NUM_PORTS) & 0x7F
            selected = sel_port >> (index * PORT_W) & 0x7
            has_selection = sel_valid >> index & 1
            for o in bits_of(mask & ~out_grant):
                vc_bit = o * nv + v
                if not out_free >> vc_bit & 1:
                    reason = VC_OWNED
                elif credits >> (vc_bit * CREDIT_W) & CREDIT_MASK == 0:
                    reason = NO_CREDIT
                    starved.setdefault(o, []).append(v)
                elif not has_selection:
                    reason = NO_SELECTION
                elif selected != o:
                    reason = SELECTED_OTHER
                elif not va_grant >> index & 1:
                    reason = LOST_VA
                elif not picked:
                    reason = STAGE_A
                else:
                    reason = self._switch_reason(out_pick, o, p)
                self._candidate(best, o, reason, in_won, p)

        for o in connected:
            if out_grant >> o & 1:
                continue
            if o not in best:
                self.idle_no_demand[o] += 1
                continue
            reason = best[o]
            if (out_pick >> (o * NUM_PORTS)) & 0x7F:
                reason = SPEC_DROP
            self.bins[reason][o] += 1
            if reason == NO_CREDIT:
                self._starved_output(k, o, starved[o])

    def _switch_reason(self, out_pick: int, o: int, p: int) -> int:
        winner = (out_pick >> (o * NUM_PORTS)) & 0x7F
        if winner >> p & 1:
            # An output that picked this VC is idle only after dropping a
            # speculative request, and this VC made none.
            self.inconsistent += 1
        return LOST_SWITCH

    def _starved_output(self, k: int, o: int, vcs: List[int]) -> None:
        """Splits an output idle for lack of credits by the fill of the
        neighbor's class buffers: either the flits held there are all that
        the sending rule allows for each waiting VC, or some of the missing
        credits are still in flight."""
        if o == PORT_LOCAL:
            self.starved[STARVED_LOCAL] += 1
            return
        neighbor = k + self.neighbor_step[o]
        full = all(self._held_full(neighbor, o ^ 1, v) for v in vcs)
        self.starved[STARVED_FULL if full else STARVED_FLIGHT] += 1

    def _held_full(self, k: int, port: int, v: int) -> bool:
        what = "input VC count of node %d" % k
        held = read(self._input_count(k, port, v), what)
        if self.num_vcs == 2:
            return held >= VC_SLOTS
        other = read(self._input_count(k, port, v ^ 2), what)
        return held + max(other, GUARANTEED_SLOTS) >= CLASS_SLOTS

    def _input_count(self, k: int, port: int, v: int):
        """Flits that the neighbor's input unit holds for VC v, counted in its
        class buffer."""
        key = (k, port, v)
        handle = self._counts.get(key)
        if handle is None:
            path = "u_mesh.g_node[%d].u_node.u_router.g_input[%d].u_input_unit" % (k, port)
            router = self.dut.u_mesh.g_node[k].u_node.u_router
            unit = find_net(find_net(router, path, "g_input")[port], path, "u_input_unit")
            handle = find_net(unit, path, "buf_count")[v]
            self._counts[key] = handle
        return handle

    def _candidate(self, best, o: int, reason: int, in_won: int, p: int) -> None:
        self.candidates[reason] += 1
        if reason == STAGE_A:
            if in_won >> p & 1:
                self.stage_a_elsewhere += 1
            else:
                self.stage_a_nowhere += 1
        if reason > best.get(o, -1):
            best[o] = reason

    def _check_selection(self, va_grant, masks, sel_port, previous) -> None:
        """Rebuilds the choice of each newly granted head from the credits and
        free flags of the previous cycle and counts those left to tie order."""
        credits, sel_free = previous
        nv = self.num_vcs
        for index in bits_of(va_grant):
            v = index % nv
            mask = masks >> (index * NUM_PORTS) & 0x7F
            counts = {}
            for o in bits_of(mask):
                bit = o * nv + v
                count = credits >> (bit * CREDIT_W) & CREDIT_MASK
                if sel_free >> bit & 1 and count:
                    counts[o] = count
            if not counts:
                self.mismatches += 1
                continue
            top = max(counts.values())
            leaders = [o for o, c in counts.items() if c == top]
            choice = min(leaders, key=lambda o: TIE_RANK[o])
            self.selections += 1
            if len(counts) > 1:
                self.adaptive += 1
                if len(leaders) > 1:
                    self.ties += 1
            if choice != (sel_port >> (index * PORT_W) & 0x7):
                self.mismatches += 1

    # -------------------------------------------------------------------------
    # NI ingress
    # -------------------------------------------------------------------------
    def _sample_ingress(self) -> None:
        valid = read(self.tvalid, "s_axis_tvalid")
        ready = read(self.tready, "s_axis_tready")
        everyone = (1 << self.num_nodes) - 1
        self.ready_cycles += self.num_nodes
        not_valid = ~valid & everyone
        if not_valid:
            for k in bits_of(not_valid):
                self.node_valid_low[k] += 1
            self.valid_low += bin(not_valid).count("1")
            self.valid_low_ready += bin(not_valid & ready).count("1")
        for k in bits_of(~ready & everyone):
            nets = self.ingress[k]
            state = read(nets["state_q"], "ingress state of node %d" % k)
            held = read(nets["beat_valid_q"], "ingress beat of node %d" % k)
            credit = read(nets["credit_ok"], "ingress credit of node %d" % k)
            start = read(nets["start_ok_i"], "throttle of node %d" % k)
            if held and not credit:
                name = READY_BINS[0] if state == INGRESS_SEND else READY_BINS[1]
            elif state == INGRESS_IDLE and not start:
                name = READY_BINS[2]
            else:
                name = READY_BINS[3]
            self.ready_low[name][valid >> k & 1] += 1

    # -------------------------------------------------------------------------
    # Report
    # -------------------------------------------------------------------------
    def check(self) -> None:
        """A rebuilt selection or an output state that the classification
        cannot explain means the monitor no longer matches the RTL."""
        if self.cycles == 0:
            raise MonitorError("performance monitor sampled no cycle")
        if self.mismatches or self.inconsistent:
            raise MonitorError("performance monitor: %d selections not rebuilt, %d idle outputs "
                               "not explained; perf_monitor.py no longer matches the RTL"
                               % (self.mismatches, self.inconsistent))

    def report(self, title: str) -> List[str]:
        lines = ["%s: %d cycles, %d nodes, %d VCs per port" % (
            title, self.cycles, self.num_nodes, self.num_vcs)]
        if self._delivered[1] is not None and self.cycles:
            accepted = sum(b - a for a, b in zip(self._accept_start, self._accept_end))
            delivered = self._delivered[1] - self._delivered[0]
            scale = self.cycles * self.num_nodes
            lines.append("in the sampled cycles: %.3f flits/node/cycle accepted at ingress, "
                         "%.3f delivered at egress" % (accepted / scale, delivered / scale))
        lines.append("monitor CPU time %.1f s of %.1f s for the whole process so far"
                     % (self.cpu_seconds, time.process_time()))
        lines += self._output_table()
        lines += self._candidate_table()
        lines += self._selection_table()
        lines += self._ready_table()
        lines += self._link_table()
        return lines

    def _group(self, per_port, ports) -> int:
        return sum(per_port[o] for o in ports)

    def _output_table(self) -> List[str]:
        header = "%-46s %9s %6s" % ("Output cycles", "all", "%") + "".join(
            " %8s" % name for name, _ in GROUPS)
        rule = "-" * len(header)
        lines = ["", "Router outputs, one bin per output-cycle", rule, header, rule]
        total = sum(self.output_cycles)
        idle_demand = sum(sum(v) for v in self.bins.values())

        def row(name, per_port, base):
            count = sum(per_port)
            share = 100.0 * count / base if base else 0.0
            return "%-46s %9d %6.1f" % (name, count, share) + "".join(
                " %8d" % self._group(per_port, ports) for _, ports in GROUPS)

        lines.append(row("connected output-cycles", self.output_cycles, total))
        lines.append(row("flit sent", self.busy, total))
        lines.append(row("idle, no front flit wants it", self.idle_no_demand, total))
        idle_per_port = [sum(self.bins[b][o] for b in BIN_NAMES) for o in range(NUM_PORTS)]
        lines.append(row("idle while a front flit wants it", idle_per_port, total))
        lines.append(rule)
        lines.append("%-46s %9s %6s" % ("Idle with demand, by precedence", "", "% idle"))
        for reason in BIN_ORDER:
            lines.append(row("  " + BIN_NAMES[reason], self.bins[reason], idle_demand))
        lines.append(rule)
        for name, count in self.starved.items():
            lines.append("%-46s %9d %6.1f" % ("  no credit: " + name, count,
                                              100.0 * count / idle_demand if idle_demand else 0))
        lines.append(rule)
        return lines

    def _candidate_table(self) -> List[str]:
        total = sum(self.candidates.values())
        lines = ["", "Front flits of idle outputs, each counted once per output it could use",
                 "-" * 66]
        for reason in BIN_ORDER:
            if reason == SPEC_DROP:
                continue
            count = self.candidates[reason]
            lines.append("%-50s %8d %6.1f" % (BIN_NAMES[reason], count,
                                               100.0 * count / total if total else 0.0))
            if reason == STAGE_A:
                lines.append("%-50s %8d" % ("  picked VC was switched elsewhere",
                                            self.stage_a_elsewhere))
                lines.append("%-50s %8d" % ("  picked VC was switched nowhere",
                                            self.stage_a_nowhere))
        lines.append("-" * 66)
        return lines

    def _selection_table(self) -> List[str]:
        def share(count, base):
            return "%8d %6.1f" % (count, 100.0 * count / base if base else 0.0)

        return ["", "Output selection of heads granted a VC", "-" * 66,
                "%-50s %8d" % ("heads granted a VC", self.selections),
                "%-50s %s" % ("two or more eligible outputs", share(self.adaptive,
                                                                    self.selections)),
                "%-50s %s" % ("  decided by tie order (equal best credits)",
                              share(self.ties, self.selections)),
                "-" * 66]

    def _ready_table(self) -> List[str]:
        low = sum(a + b for a, b in self.ready_low.values())
        lines = ["", "NI ingress TREADY low, node-cycles", "-" * 66,
                 "%-36s %9s %9s %9s" % ("Reason", "TVALID=1", "TVALID=0", "% cycles")]
        for name in READY_BINS:
            without, with_valid = self.ready_low[name]
            lines.append("%-36s %9d %9d %9.1f" % (
                name, with_valid, without,
                100.0 * (with_valid + without) / self.ready_cycles if self.ready_cycles else 0))
        lines.append("%-36s %9d %9s %9.1f" % ("all", low, "",
                                               100.0 * low / self.ready_cycles
                                               if self.ready_cycles else 0))
        lines += ["-" * 66,
                  "%-50s %8d %6.1f" % ("TVALID low, node-cycles", self.valid_low,
                                       100.0 * self.valid_low / self.ready_cycles
                                       if self.ready_cycles else 0),
                  "%-50s %8d" % ("  of which TREADY high (source gap)", self.valid_low_ready),
                  "%-50s %8d" % ("  most at one node", max(self.node_valid_low)),
                  "-" * 66]
        return lines

    def _link_table(self) -> List[str]:
        if self._link_end is None:
            self._link_end = list(self.env.link_flits)
            self._accept_end = list(self.env.node_accepted)
        mx, my, mz = self.mesh
        flits = [b - a for a, b in zip(self._link_start, self._link_end)]
        accepted = [b - a for a, b in zip(self._accept_start, self._accept_end)]
        cycles = max(self.cycles, 1)
        lines = ["", "Link utilization, flits per link per cycle", "-" * 66,
                 "%-8s %9s %9s %9s %9s" % ("Layer", "E/W", "N/S", "U/D", "inject")]
        columns = [[0, 0] for _ in range(3)]
        for z in range(mz):
            cells = []
            for d, ports in enumerate(((0, 1), (2, 3), (4, 5))):
                count = links = 0
                for k in range(self.num_nodes):
                    if self.env.coord(k)[2] != z:
                        continue
                    for o in ports:
                        if o in self.connected[k]:
                            links += 1
                            count += flits[k * NUM_DIRS + o]
                columns[d][0] += count
                columns[d][1] += links
                cells.append("%9.3f" % (count / links / cycles) if links else "%9s" % "-")
            nodes = [k for k in range(self.num_nodes) if self.env.coord(k)[2] == z]
            inject = sum(accepted[k] for k in nodes) / len(nodes) / cycles
            lines.append("%-8s %s %9.3f" % ("z=%d" % z, " ".join(cells), inject))
        cells = ["%9.3f" % (c / n / cycles) if n else "%9s" % "-" for c, n in columns]
        inject = sum(accepted) / self.num_nodes / cycles
        lines += ["%-8s %s %9.3f" % ("all", " ".join(cells), inject), "-" * 66,
                  "%-50s %.3f to %.3f" % ("injection of one node, flits/cycle",
                                          min(accepted) / cycles, max(accepted) / cycles)]
        return lines

    def write(self, title: str, path: str = "perf_breakdown.txt") -> List[str]:
        lines = self.report(title)
        with open(path, "a") as handle:
            handle.write("\n".join(lines) + "\n\n")
        for line in lines:
            self.env.log.info(line)
        return lines

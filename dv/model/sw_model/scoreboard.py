# =============================================================================
# scoreboard.py : delivery, hop and drain checks of the mesh
# =============================================================================

from typing import Dict, List, Optional

from .packets import KIND_OK, Header, Packet, Tag
from .routing import (
    MODE_THB,
    MODE_TRB,
    PORT_NAMES,
    Coord,
    hop_bound,
    in_mesh,
    pack_coord,
    port_string,
    route,
    mask_to_ports,
    step,
)


class Scoreboard:
    """Checks packets against the specification as they move and arrive.

    Errors are collected with the cycle they were seen in. A test fails when
    errors() is not empty at its end.
    """

    def __init__(self, mesh, thermal_en: bool = True, nonminimal_en: bool = True,
                 max_errors: int = 50):
        self.mesh = tuple(mesh)
        self.thermal_en = thermal_en
        self.nonminimal_en = nonminimal_en
        self.max_errors = max_errors
        self.packets: Dict[int, Packet] = {}
        self._errors: List[str] = []
        self.hop_count = 0
        self.delivered_count = 0
        self.flip_cycle: Optional[int] = None
        self.coords = [self.coord(k) for k in range(self.num_nodes)]

    # -------------------------------------------------------------------------
    # Geometry
    # -------------------------------------------------------------------------
    @property
    def num_nodes(self) -> int:
        return self.mesh[0] * self.mesh[1] * self.mesh[2]

    def coord(self, k: int) -> Coord:
        mx, my, _ = self.mesh
        return Coord(k % mx, (k // mx) % my, k // (mx * my))

    def index(self, coord) -> int:
        return coord[0] + self.mesh[0] * (coord[1] + self.mesh[1] * coord[2])

    # -------------------------------------------------------------------------
    # Errors
    # -------------------------------------------------------------------------
    def error(self, cycle, text: str) -> None:
        if len(self._errors) < self.max_errors:
            self._errors.append("cycle %s: %s" % (cycle, text))

    def errors(self) -> List[str]:
        return list(self._errors)

    # -------------------------------------------------------------------------
    # Stimulus side
    # -------------------------------------------------------------------------
    def add(self, packet: Packet) -> None:
        self.packets[packet.packet_id] = packet

    def accepted(self, cycle: int, node: int, tag_value: int) -> None:
        """First beat of a packet accepted at node's AXI slave."""
        tag = Tag.unpack(tag_value)
        packet = self.packets.get(tag.packet_id)
        if packet is None or packet.src_node != node:
            self.error(cycle, "node %d accepted unknown beat %s" % (node, tag))
            return
        if tag.seq == 0 and packet.accept_cycle is None:
            packet.accept_cycle = cycle

    # -------------------------------------------------------------------------
    # Head flits on mesh links
    # -------------------------------------------------------------------------
    def hop(self, cycle: int, k: int, port: int, header_value: int, tag_value: int,
            vc: Optional[int] = None) -> None:
        self.hop_count += 1
        tag = Tag.unpack(tag_value)
        header = Header.unpack(header_value)
        here = self.coords[k]
        where = "head on link %d.%s" % (k, PORT_NAMES[port])
        packet = self.packets.get(tag.packet_id)
        if packet is None or tag.seq != 0:
            self.error(cycle, "%s carries unknown or non-head payload %s" % (where, tag))
            return
        if packet.dropped:
            self.error(cycle, "%s belongs to dropped packet %d" % (where, packet.packet_id))
            return

        # Stamped fields
        if header.dst != packet.dst or header.src != packet.src:
            self.error(cycle, "%s of packet %d: header %s->%s, sent %s->%s" % (
                where, packet.packet_id, header.src, header.dst, packet.src, packet.dst))
        if header.msg_class != packet.msg_class:
            self.error(cycle, "%s of packet %d: class %d, sent %d" % (
                where, packet.packet_id, header.msg_class, packet.msg_class))
        stamp = (header.mode, header.lth, header.epoch)
        if packet.stamp is None:
            packet.stamp = stamp
            self._check_stamp(cycle, where, packet, header)
        elif stamp != packet.stamp:
            self.error(cycle, "%s of packet %d: stamp %s changed from %s" % (
                where, packet.packet_id, stamp, packet.stamp))
        if vc is not None and vc != (header.epoch << 1 | header.msg_class):
            self.error(cycle, "%s of packet %d on VC %d, header says {%d,%d}" % (
                where, packet.packet_id, vc, header.epoch, header.msg_class))

        # Path continuity
        previous = packet.hops[-1] if packet.hops else None
        expected_at = packet.src if previous is None else step(self.coords[previous[1]], previous[2])
        if tuple(here) != tuple(expected_at):
            self.error(cycle, "%s of packet %d: head is at %s, expected at %s" % (
                where, packet.packet_id, here, expected_at))
        packet.hops.append((cycle, k, port))

        # Permitted by the routing function at this node
        mode, lth, _ = packet.stamp
        permitted = route(here, packet.src, packet.dst, mode, lth, self.mesh[2], self.nonminimal_en)
        if port not in permitted:
            self.error(cycle, "%s of packet %d (%s->%s mode %d L_th %d): port %s not in %s" % (
                where, packet.packet_id, packet.src, packet.dst, mode, lth,
                PORT_NAMES[port], port_string(permitted)))
        receiver = step(here, port)
        if not in_mesh(receiver, self.mesh):
            self.error(cycle, "%s of packet %d leaves the mesh" % (where, packet.packet_id))
            return
        expected_mask = route(receiver, packet.src, packet.dst, mode, lth, self.mesh[2],
                              self.nonminimal_en)
        if mask_to_ports(header.route_mask) != expected_mask:
            self.error(cycle, "%s of packet %d: route_mask %s, expected %s at %s" % (
                where, packet.packet_id, port_string(mask_to_ports(header.route_mask)),
                port_string(expected_mask), receiver))

        # Path bound
        bound = hop_bound(packet.src, packet.dst, self.mesh[2])
        if len(packet.hops) > bound:
            self.error(cycle, "packet %d %s->%s took %d hops, bound %d" % (
                packet.packet_id, packet.src, packet.dst, len(packet.hops), bound))

    def _check_stamp(self, cycle, where, packet, header) -> None:
        mz = self.mesh[2]
        if header.mode == MODE_TRB and header.lth != mz:
            self.error(cycle, "%s of packet %d: Tr_B with L_th %d" % (
                where, packet.packet_id, header.lth))
        if header.mode == MODE_THB and header.lth > mz:
            self.error(cycle, "%s of packet %d: L_th %d above MZ" % (
                where, packet.packet_id, header.lth))
        if not self.thermal_en and (header.mode != MODE_TRB or header.epoch != 0):
            self.error(cycle, "%s of packet %d: mode %d epoch %d without thermal regulation" % (
                where, packet.packet_id, header.mode, header.epoch))

    def tail_accepted(self, cycle: int, node: int, tag_value: int) -> None:
        """Tail of a packet accepted at node's AXI master."""
        packet = self.packets.get(Tag.unpack(tag_value).packet_id)
        if packet is not None and packet.tail_cycle is None:
            packet.tail_cycle = cycle

    # -------------------------------------------------------------------------
    # Deliveries at AXI masters
    # -------------------------------------------------------------------------
    def delivered(self, cycle, node: int, beats: List[int], tid, tuser) -> None:
        if not beats:
            self.error(cycle, "empty frame at node %d" % node)
            return
        tag = Tag.unpack(beats[0])
        packet = self.packets.get(tag.packet_id)
        where = "node %d egress" % node
        if packet is None:
            self.error(cycle, "%s delivered unknown packet %s" % (where, tag))
            return
        packet.delivered += 1
        self.delivered_count += 1
        packet.deliver_cycle = cycle
        if packet.delivered > 1:
            self.error(cycle, "%s delivered packet %d a second time" % (where, packet.packet_id))
        if packet.dropped:
            self.error(cycle, "%s delivered packet %d that ingress must drop (%s)" % (
                where, packet.packet_id, packet.kind))
            return
        if self.index(packet.dst) != node:
            self.error(cycle, "%s delivered packet %d addressed to %s" % (
                where, packet.packet_id, packet.dst))
        expected = packet.expected_beats
        if beats != expected:
            first_bad = next((i for i, (a, b) in enumerate(zip(beats, expected)) if a != b), None)
            self.error(cycle, "%s packet %d: %d beats, expected %d, first mismatch at beat %s" % (
                where, packet.packet_id, len(beats), len(expected), first_bad))
        self._check_sideband(cycle, where, packet, "TID", tid, pack_coord(packet.src))
        self._check_sideband(cycle, where, packet, "TUSER", tuser, packet.msg_class)
        if packet.hops:
            cycle_, k, port = packet.hops[-1]
            last = step(self.coords[k], port)
            if tuple(last) != tuple(packet.dst):
                self.error(cycle, "%s packet %d: last hop ends at %s" % (
                    where, packet.packet_id, last))
        elif packet.src != packet.dst and packet.kind == KIND_OK:
            self.error(cycle, "%s packet %d arrived with no hop seen" % (
                where, packet.packet_id))

    def _check_sideband(self, cycle, where, packet, name, value, expected) -> None:
        values = value if isinstance(value, list) else [value]
        if any(v != expected for v in values):
            self.error(cycle, "%s packet %d: %s %s, expected %d" % (
                where, packet.packet_id, name, values, expected))

    # -------------------------------------------------------------------------
    # Drain barrier
    # -------------------------------------------------------------------------
    def epoch_flip(self, cycle: int, epoch: int) -> None:
        self.flip_cycle = cycle

    def drained_set(self, cycle: int, epoch: int) -> None:
        """The root confirmed the drain of set 1 - epoch."""
        old = 1 - epoch
        for packet in self.packets.values():
            if packet.accept_cycle is None or packet.dropped:
                continue
            if packet.deliver_cycle is not None and packet.delivered:
                continue
            if packet.stamp is not None:
                is_old = packet.stamp[2] == old
            else:
                # Unseen on links: old when accepted before the flip existed
                is_old = self.flip_cycle is not None and packet.accept_cycle < self.flip_cycle
            if is_old:
                self.error(cycle, "drained set for epoch set %d while packet %d is undelivered" % (
                    old, packet.packet_id))

    # -------------------------------------------------------------------------
    # End of test
    # -------------------------------------------------------------------------
    def outstanding(self) -> List[Packet]:
        return [p for p in self.packets.values() if not p.dropped and p.delivered == 0]

    def final_check(self, cycle=None) -> None:
        for packet in self.packets.values():
            if not packet.dropped and packet.delivered == 0:
                self.error(cycle, "packet %d %s->%s (%s, %d beats) never delivered, %d hops seen" % (
                    packet.packet_id, packet.src, packet.dst, packet.kind, len(packet.beats),
                    len(packet.hops)))

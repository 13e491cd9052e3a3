# =============================================================================
# packets.py : packet, header and payload tag formats
# =============================================================================

import random
from dataclasses import dataclass, field
from typing import List, NamedTuple, Optional

from .routing import Coord, pack_coord, unpack_coord

FLIT_DATA_W = 256
DATA_MASK = (1 << FLIT_DATA_W) - 1
PKT_MIN_FLITS = 2
PKT_MAX_FLITS = 8
HEADER_W = 29

# Kinds of offered packet
KIND_OK = "ok"
KIND_RUNT = "runt"
KIND_LONG = "long"
KIND_DEST = "dest"


# -----------------------------------------------------------------------------
# Header
# -----------------------------------------------------------------------------
class Header(NamedTuple):
    dst: Coord
    src: Coord
    msg_class: int
    mode: int
    lth: int
    epoch: int
    route_mask: int

    @staticmethod
    def unpack(value: int) -> "Header":
        return Header(
            dst=unpack_coord((value >> 21) & 0xFF),
            src=unpack_coord((value >> 13) & 0xFF),
            msg_class=(value >> 12) & 1,
            mode=(value >> 11) & 1,
            lth=(value >> 8) & 7,
            epoch=(value >> 7) & 1,
            route_mask=value & 0x7F,
        )

    def pack(self) -> int:
        return (
            (pack_coord(self.dst) << 21)
            | (pack_coord(self.src) << 13)
            | (self.msg_class << 12)
            | (self.mode << 11)
            | (self.lth << 8)
            | (self.epoch << 7)
            | self.route_mask
        )


# -----------------------------------------------------------------------------
# Payload tag in the low 64 bits of every beat
# -----------------------------------------------------------------------------
# 31:0 packet id, 39:32 beat number, 47:40 beats offered, 55:48 source node
class Tag(NamedTuple):
    packet_id: int
    seq: int
    length: int
    node: int

    def pack(self) -> int:
        return (
            (self.packet_id & 0xFFFFFFFF)
            | (self.seq & 0xFF) << 32
            | (self.length & 0xFF) << 40
            | (self.node & 0xFF) << 48
        )

    @staticmethod
    def unpack(value: int) -> "Tag":
        return Tag(
            packet_id=value & 0xFFFFFFFF,
            seq=(value >> 32) & 0xFF,
            length=(value >> 40) & 0xFF,
            node=(value >> 48) & 0xFF,
        )


# -----------------------------------------------------------------------------
# Packet
# -----------------------------------------------------------------------------
@dataclass
class Packet:
    packet_id: int
    src_node: int
    src: Coord
    dst: Coord
    tdest: int
    msg_class: int
    beats: List[int]
    kind: str = KIND_OK
    accept_cycle: Optional[int] = None
    stamp: Optional[tuple] = None
    hops: List[tuple] = field(default_factory=list)
    delivered: int = 0
    deliver_cycle: Optional[int] = None
    tail_cycle: Optional[int] = None

    @property
    def expected_beats(self) -> List[int]:
        if self.kind == KIND_OK:
            return self.beats
        if self.kind == KIND_LONG:
            return self.beats[:PKT_MAX_FLITS]
        return []

    @property
    def dropped(self) -> bool:
        return self.kind in (KIND_RUNT, KIND_DEST)


def make_beats(rng: random.Random, packet_id: int, node: int, length: int) -> List[int]:
    beats = []
    for seq in range(length):
        tag = Tag(packet_id, seq, length, node).pack()
        beats.append((rng.getrandbits(FLIT_DATA_W - 64) << 64) | tag)
    return beats


class PacketFactory:
    """Numbers packets and fills their payloads from one seeded generator."""

    def __init__(self, rng: random.Random, mesh):
        self.rng = rng
        self.mesh = mesh
        self.next_id = 1

    def node_index(self, coord) -> int:
        return coord[0] + self.mesh[0] * (coord[1] + self.mesh[1] * coord[2])

    def make(self, src: Coord, dst: Coord, msg_class: int, length: int, kind: str = KIND_OK,
             tdest: Optional[int] = None) -> Packet:
        packet_id = self.next_id
        self.next_id += 1
        node = self.node_index(src)
        return Packet(
            packet_id=packet_id,
            src_node=node,
            src=Coord(*src),
            dst=Coord(*dst),
            tdest=pack_coord(dst) if tdest is None else tdest,
            msg_class=msg_class,
            beats=make_beats(self.rng, packet_id, node, length),
            kind=kind,
        )

# =============================================================================
# reference.py : transaction-level reference model of the AXI5 interface
# =============================================================================

from collections import deque
from dataclasses import dataclass, field
from typing import Deque, Dict, List, Optional, Set, Tuple

from .axi import (DECERR, FIXED, OKAY, READ, SLVERR, WRITE, Part, Txn, cut, lane_mask, legal,
                  local_error, local_offset, node_coord, node_field, tile_index,
                  txn_beat_addresses, byte_lanes, worst, NODE_LSB)
from .memory import Image, memory_btrace, memory_resp, memory_rtrace
from .registers import Registers


# -----------------------------------------------------------------------------
# Model state of one transaction
# -----------------------------------------------------------------------------
@dataclass
class Expect:
    txn: Txn
    tile: int
    target: Optional[int]
    error: int
    serial: int
    parts: List["PartState"] = field(default_factory=list)
    allowed: Dict[int, Set[int]] = field(default_factory=dict)
    writes: Dict[int, int] = field(default_factory=dict)
    passing: Dict[int, Set[int]] = field(default_factory=dict)
    beat: int = 0
    done: bool = False
    concurrent: Set["Expect"] = field(default_factory=set)
    committed: bool = False

    def __hash__(self):
        return id(self)

    def __eq__(self, other):
        return self is other


@dataclass
class PartState:
    expect: Expect
    part: Part
    index: int
    at_memory: bool = False
    done: bool = False


def _part_key(direction, addr, length, size, burst, cache, prot, qos, region, trace):
    return (direction, addr, length, size, burst, cache, prot, qos, region, trace)


# -----------------------------------------------------------------------------
# Reference model
# -----------------------------------------------------------------------------
class Reference:
    """Predicts every response at the subordinate ports, every fabric
    transaction at the manager ports and the register contents, and checks
    what the testbench observes against them. Checks return error strings."""

    def __init__(self, mesh: Tuple[int, int, int], node_lsb: int = NODE_LSB):
        self.mesh = mesh
        self.node_lsb = node_lsb
        self.num_tiles = mesh[0] * mesh[1] * mesh[2]
        self.image = Image()
        self.serial = 0
        self.order: Dict[Tuple[int, str, int], Deque[Expect]] = {}
        self.active_read: Dict[int, Optional[Expect]] = {}
        self.pending: Dict[int, List[Expect]] = {}
        self.reads: Dict[int, List[Expect]] = {}
        self.parts: Dict[int, List[PartState]] = {}
        self.history: List[Expect] = []
        self.regs = [Registers() for _ in range(self.num_tiles)]
        self.completed = {READ: 0, WRITE: 0}

    # -------------------------------------------------------------------------
    # Issue at the subordinate port (handshake order)
    # -------------------------------------------------------------------------
    def issue(self, tile: int, txn: Txn) -> Expect:
        reason = legal(txn)
        if reason:
            raise ValueError("illegal stimulus: %s" % reason)
        self.serial += 1
        txn.tile = tile
        txn.serial = self.serial
        error = local_error(txn, self.mesh, self.node_lsb)
        target = None
        if error != DECERR:
            target = tile_index(node_coord(node_field(txn.addr, self.node_lsb)), self.mesh)
        expect = Expect(txn, tile, target, error, self.serial)
        self.order.setdefault((tile, txn.direction, txn.id), deque()).append(expect)

        if error != OKAY:
            self.regs[tile].event(error, txn)
            return expect

        expect.parts = [PartState(expect, part, index) for index, part in enumerate(cut(txn))]
        self.parts.setdefault(target, []).extend(expect.parts)
        if txn.direction == READ:
            self._issue_read(expect)
        else:
            self._issue_write(expect)
        return expect

    def _read_offsets(self, txn: Txn):
        for addr in txn_beat_addresses(txn):
            low, high = byte_lanes(addr, txn.size)
            base = addr - addr % 32
            for lane in range(low, high + 1):
                yield local_offset(base + lane, self.node_lsb)

    def _issue_read(self, expect: Expect) -> None:
        target = expect.target
        for offset in self._read_offsets(expect.txn):
            if offset in expect.allowed:
                continue
            values = self.image.get(target, offset)
            for write in self.pending.get(target, []):
                values |= write.passing.get(offset, set())
            expect.allowed[offset] = values
        self.reads.setdefault(target, []).append(expect)

    def _issue_write(self, expect: Expect) -> None:
        txn, target = expect.txn, expect.target
        for addr, data, strobe in zip(txn_beat_addresses(txn), txn.wdata, txn.wstrb):
            base = addr - addr % 32
            strobe &= lane_mask(addr, txn.size)
            for lane in range(32):
                if strobe >> lane & 1:
                    offset = local_offset(base + lane, self.node_lsb)
                    if memory_resp(offset) == OKAY:
                        value = (data >> (8 * lane)) & 0xFF
                        expect.writes[offset] = value
                        expect.passing.setdefault(offset, set()).add(value)

        for other in self.pending.get(target, []):
            if not (other.tile == expect.tile and other.txn.id == expect.txn.id):
                other.concurrent.add(expect)
                expect.concurrent.add(other)
        self.pending.setdefault(target, []).append(expect)

        for read in self.reads.get(target, []):
            for offset, values in expect.passing.items():
                if offset in read.allowed:
                    read.allowed[offset] |= values

    def _commit_write(self, expect: Expect) -> None:
        target = expect.target
        for offset, value in expect.writes.items():
            values = {value}
            if any(other.committed and offset in other.writes for other in expect.concurrent):
                values |= self.image.get(target, offset)
            self.image.set(target, offset, values)
        expect.committed = True
        self.pending[target].remove(expect)

    # -------------------------------------------------------------------------
    # Expected responses
    # -------------------------------------------------------------------------
    def expected_rresp(self, expect: Expect, beat: int) -> int:
        if expect.error != OKAY:
            return expect.error
        addr = txn_beat_addresses(expect.txn)[beat]
        return memory_resp(local_offset(addr, self.node_lsb))

    def expected_rtrace(self, expect: Expect, beat: int) -> int:
        txn = expect.txn
        if expect.error != OKAY:
            return txn.trace
        return memory_rtrace(txn.trace, txn_beat_addresses(txn)[beat], txn.size)

    def expected_bresp(self, expect: Expect) -> int:
        if expect.error != OKAY:
            return expect.error
        resp = OKAY
        for state in expect.parts:
            first = txn_beat_addresses(expect.txn)[state.part.first_beat]
            resp = worst(resp, memory_resp(local_offset(first, self.node_lsb)))
        return resp

    def expected_btrace(self, expect: Expect) -> int:
        return expect.txn.trace if expect.error != OKAY else memory_btrace(expect.txn.trace)

    # -------------------------------------------------------------------------
    # Checks at the subordinate port
    # -------------------------------------------------------------------------
    def on_r(self, tile: int, rid: int, rdata: int, rresp: int, rlast: int, rtrace: int,
             ridunq: int) -> List[str]:
        where = "tile %d R id %d" % (tile, rid)
        active = self.active_read.get(tile)
        if active is not None and active.txn.id != rid:
            return ["%s: interleaved into the burst of id %d at beat %d"
                    % (where, active.txn.id, active.beat)]
        queue = self.order.get((tile, READ, rid))
        if not queue:
            return ["%s: no read of this ID is outstanding" % where]
        expect = queue[0]
        txn = expect.txn
        beat = expect.beat
        where += " addr 0x%x beat %d of %d" % (txn.addr, beat, txn.beats)
        errors = []

        want_resp = self.expected_rresp(expect, beat)
        if rresp != want_resp:
            errors.append("%s: RRESP %d, expected %d" % (where, rresp, want_resp))
        want_trace = self.expected_rtrace(expect, beat)
        if rtrace != want_trace:
            errors.append("%s: RTRACE %d, expected %d" % (where, rtrace, want_trace))
        if ridunq != txn.idunq:
            errors.append("%s: RIDUNQ %d, expected %d" % (where, ridunq, txn.idunq))
        want_last = int(beat == txn.len)
        if rlast != want_last:
            errors.append("%s: RLAST %d, expected %d" % (where, rlast, want_last))
        errors += self._check_rdata(expect, beat, rdata, want_resp, where)

        expect.beat += 1
        if expect.beat > txn.len or rlast:
            queue.popleft()
            expect.done = True
            self.active_read[tile] = None
            if expect.target is not None and expect in self.reads.get(expect.target, []):
                self.reads[expect.target].remove(expect)
            self.completed[READ] += 1
        else:
            self.active_read[tile] = expect
        return errors

    def _check_rdata(self, expect: Expect, beat: int, rdata: int, resp: int,
                     where: str) -> List[str]:
        txn = expect.txn
        addr = txn_beat_addresses(txn)[beat]
        low, high = byte_lanes(addr, txn.size)
        if expect.error != OKAY:
            mask = lane_mask(addr, txn.size)
            got = 0
            for lane in range(32):
                if mask >> lane & 1:
                    got |= ((rdata >> (8 * lane)) & 0xFF) << (8 * lane)
            return [] if got == 0 else ["%s: data of a locally answered error not zero" % where]
        if resp != OKAY:
            return []
        base = addr - addr % 32
        bad = []
        for lane in range(low, high + 1):
            offset = local_offset(base + lane, self.node_lsb)
            value = (rdata >> (8 * lane)) & 0xFF
            allowed = expect.allowed.get(offset)
            if allowed is not None and value not in allowed:
                bad.append("lane %d 0x%02x not in %s" % (lane, value,
                                                           sorted("0x%02x" % v for v in allowed)))
        if bad:
            return ["%s: read data wrong: %s%s" % (where, "; ".join(bad[:4]),
                                                   " ..." if len(bad) > 4 else "")]
        return []

    def on_b(self, tile: int, bid: int, bresp: int, btrace: int, bidunq: int) -> List[str]:
        where = "tile %d B id %d" % (tile, bid)
        queue = self.order.get((tile, WRITE, bid))
        if not queue:
            return ["%s: no write of this ID is outstanding" % where]
        expect = queue.popleft()
        txn = expect.txn
        where += " addr 0x%x len %d" % (txn.addr, txn.len)
        errors = []
        want = self.expected_bresp(expect)
        if bresp != want:
            errors.append("%s: BRESP %d, expected %d" % (where, bresp, want))
        want_trace = self.expected_btrace(expect)
        if btrace != want_trace:
            errors.append("%s: BTRACE %d, expected %d" % (where, btrace, want_trace))
        if bidunq != txn.idunq:
            errors.append("%s: BIDUNQ %d, expected %d" % (where, bidunq, txn.idunq))
        if expect.error == OKAY:
            missing = [s.index for s in expect.parts if not s.done]
            if missing:
                errors.append("%s: B before the memory answered parts %s" % (where, missing))
            self._commit_write(expect)
        expect.done = True
        self.completed[WRITE] += 1
        return errors

    # -------------------------------------------------------------------------
    # Checks at the manager port (tile memory)
    # -------------------------------------------------------------------------
    def on_memory_request(self, target: int, direction: str, addr: int, length: int, size: int,
                          burst: int, cache: int, prot: int, qos: int, region: int,
                          trace: int, wbeats=None) -> Tuple[Optional[PartState], List[str]]:
        """Matches a request at a tile memory to a predicted fabric transaction.
        wbeats is [(data, strb, wtrace)] for writes."""
        key = _part_key(direction, addr, length, size, burst, cache, prot, qos, region, trace)
        where = "tile %d memory %s addr 0x%x len %d burst %d" % (target, direction, addr, length,
                                                                   burst)
        candidates = [s for s in self.parts.get(target, [])
                      if not s.at_memory and self._key(s) == key
                      and (wbeats is None or self._wbeats_match(s, wbeats))]
        if not candidates:
            return None, ["%s: matches no outstanding fabric transaction" % where]
        for state in candidates:
            if not self._order_violations(state):
                break
        else:
            state = candidates[0]
            return state, ["%s: %s" % (where, v) for v in self._order_violations(state)]
        state.at_memory = True
        return state, []

    def precheck_write(self, target: int, addr: int, length: int, size: int, burst: int,
                       cache: int, prot: int, qos: int, region: int, trace: int) -> List[str]:
        """Order check of a write at its AW, before its W beats have arrived.
        Only an error if every fabric write that the AW can belong to breaks
        the order."""
        key = _part_key(WRITE, addr, length, size, burst, cache, prot, qos, region, trace)
        candidates = [s for s in self.parts.get(target, [])
                      if not s.at_memory and self._key(s) == key]
        if not candidates or any(not self._order_violations(s) for s in candidates):
            return []
        where = "tile %d memory write addr 0x%x len %d at AW" % (target, addr, length)
        return ["%s: %s" % (where, v) for v in self._order_violations(candidates[0])]

    def _key(self, state: PartState):
        txn = state.expect.txn
        return _part_key(txn.direction, state.part.addr, state.part.len, txn.size,
                         state.part.burst, txn.cache, txn.prot, txn.qos, txn.region, txn.trace)

    def _wbeats_match(self, state: PartState, wbeats) -> bool:
        txn = state.expect.txn
        first = state.part.first_beat
        if len(wbeats) != state.part.beats:
            return False
        for k, (data, strb, wtrace) in enumerate(wbeats):
            if strb != txn.wstrb[first + k] or wtrace != txn.wtrace[first + k]:
                return False
            mask = 0
            for lane in range(32):
                if strb >> lane & 1:
                    mask |= 0xFF << (8 * lane)
            if (data ^ txn.wdata[first + k]) & mask:
                return False
        return True

    def _order_violations(self, state: PartState) -> List[str]:
        expect = state.expect
        txn = expect.txn
        found = []
        if txn.direction == WRITE and txn.burst == FIXED and state.index > 0:
            previous = expect.parts[state.index - 1]
            if not previous.done:
                found.append("FIXED write part %d before the response of part %d"
                             % (state.index, state.index - 1))
        if not any(s.at_memory for s in expect.parts):
            for earlier in self.history_of(expect):
                if not all(s.done for s in earlier.parts):
                    found.append("overtook id %d transaction at 0x%x (hazard order)"
                                 % (earlier.txn.id, earlier.txn.addr))
        return found

    def history_of(self, expect: Expect):
        """Earlier outstanding transactions that the hazard rule orders before it."""
        txn = expect.txn
        queue = self.order.get((expect.tile, txn.direction, txn.id), ())
        for earlier in queue:
            if earlier is expect:
                break
            if earlier.error != OKAY or earlier.target != expect.target:
                continue
            if (not earlier.txn.modifiable or not txn.modifiable
                    or earlier.txn.page == txn.page):
                yield earlier

    def on_memory_done(self, state: PartState) -> None:
        state.done = True

    # -------------------------------------------------------------------------
    # Reset and end of test
    # -------------------------------------------------------------------------
    def reset(self) -> None:
        """A fabric reset loses every outstanding transaction. A byte of a write
        cut short may hold its old value or any value the write passed through
        (a FIXED write stops at a part boundary)."""
        for target, writes in self.pending.items():
            for expect in writes:
                for offset, values in expect.passing.items():
                    self.image.set(target, offset, self.image.get(target, offset) | values)
        self.order.clear()
        self.active_read.clear()
        self.pending.clear()
        self.reads.clear()
        self.parts.clear()
        self.regs = [Registers() for _ in range(self.num_tiles)]

    def outstanding(self) -> List[str]:
        left = []
        for (tile, direction, ident), queue in self.order.items():
            for expect in queue:
                left.append("tile %d %s id %d addr 0x%x len %d never answered"
                            % (tile, direction, ident, expect.txn.addr, expect.txn.len))
        return left

    def memory_mismatches(self, target: int, read_byte) -> List[str]:
        """Compares a tile memory with the image on every byte the image holds."""
        errors = []
        for offset in sorted(self.image.tiles.get(target, {})):
            allowed = self.image.get(target, offset)
            value = read_byte(offset)
            if value not in allowed:
                errors.append("tile %d memory 0x%x holds 0x%02x, expected %s"
                              % (target, offset, value, sorted(allowed)))
        return errors

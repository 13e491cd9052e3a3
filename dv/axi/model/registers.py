# =============================================================================
# registers.py : expected contents of the interface's APB registers
# =============================================================================

from .axi import DECERR, SLVERR, WRITE

ERR_STATUS = 0x000
IRQ_ENABLE = 0x004
CNT_DECODE = 0x008
CNT_UNSUPPORTED = 0x00C
CNT_UNMATCHED = 0x010
FIRST_ERR_ADDR_LO = 0x014
FIRST_ERR_ADDR_HI = 0x018
FIRST_ERR_INFO = 0x01C
OUTSTANDING = 0x020
TAGS_IN_USE = 0x024

MAPPED = (ERR_STATUS, IRQ_ENABLE, CNT_DECODE, CNT_UNSUPPORTED, CNT_UNMATCHED,
          FIRST_ERR_ADDR_LO, FIRST_ERR_ADDR_HI, FIRST_ERR_INFO, OUTSTANDING, TAGS_IN_USE)

BIT_DECODE = 0
BIT_UNSUPPORTED = 1
BIT_UNMATCHED = 2

KIND_DECODE = 1
KIND_UNSUPPORTED = 2
KIND_UNMATCHED = 3

COUNT_MAX = 0xFFFF


class Registers:
    """Error registers of one interface, driven by the requester's locally
    answered transactions and by APB writes."""

    def __init__(self):
        self.status = 0
        self.enable = 0
        self.counts = {KIND_DECODE: 0, KIND_UNSUPPORTED: 0, KIND_UNMATCHED: 0}
        self.first = None

    def event(self, resp: int, txn) -> None:
        kind = {DECERR: KIND_DECODE, SLVERR: KIND_UNSUPPORTED}[resp]
        self.counts[kind] = min(COUNT_MAX, self.counts[kind] + 1)
        self.status |= 1 << (kind - 1)
        if self.first is None:
            self.first = (txn.addr, txn.id, kind, int(txn.direction == WRITE))

    def unmatched(self, tag: int, source: int, write: int) -> None:
        """A dropped response packet: the capture holds the tag as its ID and
        the source node as its address."""
        self.counts[KIND_UNMATCHED] = min(COUNT_MAX, self.counts[KIND_UNMATCHED] + 1)
        self.status |= 1 << BIT_UNMATCHED
        if self.first is None:
            self.first = (source, tag, KIND_UNMATCHED, write)

    def write(self, address: int, value: int, strobe: int = 0xF) -> bool:
        """Applies an APB write; returns the expected PSLVERR. Writes to
        unmapped or read-only registers and writes with a strobe bit low have
        no effect."""
        if address not in (ERR_STATUS, IRQ_ENABLE) or strobe != 0xF:
            return True
        if address == ERR_STATUS:
            had = self.status
            self.status &= ~value & 0x7
            if had and not self.status:
                self.first = None
        else:
            self.enable = value & 0x7
        return False

    @property
    def irq(self) -> int:
        return int(bool(self.status & self.enable))

    def read(self, address: int) -> int:
        """Expected value of a register, OUTSTANDING and TAGS_IN_USE at idle."""
        if address == ERR_STATUS:
            return self.status
        if address == IRQ_ENABLE:
            return self.enable
        if address == CNT_DECODE:
            return self.counts[KIND_DECODE]
        if address == CNT_UNSUPPORTED:
            return self.counts[KIND_UNSUPPORTED]
        if address == CNT_UNMATCHED:
            return self.counts[KIND_UNMATCHED]
        if address not in (FIRST_ERR_ADDR_LO, FIRST_ERR_ADDR_HI, FIRST_ERR_INFO):
            return 0
        if self.first is None:
            return 0
        addr, ident, kind, write = self.first
        if address == FIRST_ERR_ADDR_LO:
            return addr & 0xFFFFFFFF
        if address == FIRST_ERR_ADDR_HI:
            return (addr >> 32) & 0xFFFF
        if address == FIRST_ERR_INFO:
            return (ident & 0xFF) | (kind << 8) | (write << 16) | (1 << 31)
        return 0

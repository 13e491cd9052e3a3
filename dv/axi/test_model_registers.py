# =============================================================================
# test_model_registers.py : error registers of the model
# =============================================================================

from model.axi import DECERR, READ, SLVERR, WRITE, Txn
from model import registers as regs


def txn(direction, ident, addr):
    return Txn(direction, ident, addr)


def test_counters_status_and_first_capture():
    state = regs.Registers()
    state.event(SLVERR, txn(WRITE, 7, 0x1234_5678_9ABC))
    state.event(DECERR, txn(READ, 2, 0x10))
    assert state.read(regs.ERR_STATUS) == 0x3
    assert state.read(regs.CNT_DECODE) == 1 and state.read(regs.CNT_UNSUPPORTED) == 1
    assert state.read(regs.FIRST_ERR_ADDR_LO) == 0x5678_9ABC
    assert state.read(regs.FIRST_ERR_ADDR_HI) == 0x1234
    assert state.read(regs.FIRST_ERR_INFO) == 7 | (2 << 8) | (1 << 16) | (1 << 31)


def test_interrupt_follows_enable_and_status():
    state = regs.Registers()
    state.event(DECERR, txn(READ, 1, 0))
    assert state.irq == 0
    state.write(regs.IRQ_ENABLE, 0x1)
    assert state.irq == 1
    state.write(regs.ERR_STATUS, 0x1)
    assert state.irq == 0 and state.read(regs.ERR_STATUS) == 0


def test_capture_rearms_only_when_the_last_bit_clears():
    state = regs.Registers()
    state.event(DECERR, txn(READ, 1, 0x40))
    state.event(SLVERR, txn(READ, 2, 0x80))
    state.write(regs.ERR_STATUS, 0x1)
    state.event(SLVERR, txn(READ, 3, 0xC0))
    assert state.read(regs.FIRST_ERR_ADDR_LO) == 0x40
    state.write(regs.ERR_STATUS, 0x2)
    assert state.read(regs.FIRST_ERR_INFO) == 0
    assert state.read(regs.FIRST_ERR_ADDR_LO) == 0
    state.event(SLVERR, txn(WRITE, 4, 0x100))
    assert state.read(regs.FIRST_ERR_ADDR_LO) == 0x100


def test_counters_saturate():
    state = regs.Registers()
    for _ in range(regs.COUNT_MAX + 3):
        state.event(DECERR, txn(READ, 1, 0))
    assert state.read(regs.CNT_DECODE) == regs.COUNT_MAX


def test_refused_writes():
    state = regs.Registers()
    assert state.write(regs.CNT_DECODE, 5) is True
    assert state.write(0x028, 5) is True
    assert state.write(regs.IRQ_ENABLE, 0x7, strobe=0x1) is True
    assert state.read(regs.IRQ_ENABLE) == 0
    assert state.write(regs.IRQ_ENABLE, 0x7) is False
    assert state.read(regs.IRQ_ENABLE) == 0x7

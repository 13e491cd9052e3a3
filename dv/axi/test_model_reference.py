# =============================================================================
# test_model_reference.py : order, responses, memory and hazards of the model
# =============================================================================

from model.axi import (DECERR, FIXED, INCR, OKAY, READ, SLVERR, WRITE, Txn, cut, tile_address,
                       txn_beat_addresses)
from model.memory import ERROR_PAGE_OFFSET, initial_byte, memory_rtrace
from model.reference import Reference
from model import registers as regs

MESH = (2, 2, 2)


def read(ident, addr, beats=1, size=5, burst=INCR, cache=0x3, trace=0, idunq=0):
    return Txn(READ, ident, addr, beats - 1, size, burst, cache=cache, trace=trace, idunq=idunq)


def write(ident, addr, data, size=5, burst=INCR, cache=0x3, strb=None, trace=0):
    beats = len(data)
    return Txn(WRITE, ident, addr, beats - 1, size, burst, cache=cache, trace=trace,
               wdata=list(data), wstrb=list(strb or [(1 << 32) - 1] * beats), wtrace=[0] * beats)


def memory_data(tile, addr):
    base = addr - addr % 32
    return sum(initial_byte(tile, (base + lane) & 0xFFFF) << (8 * lane) for lane in range(32))


def serve(model, target, expect):
    """Plays the memory side of every part of a transaction."""
    txn = expect.txn
    for state in expect.parts:
        part = state.part
        wbeats = None
        if txn.direction == WRITE:
            first = part.first_beat
            wbeats = [(txn.wdata[first + k], txn.wstrb[first + k], txn.wtrace[first + k])
                      for k in range(part.beats)]
        found, errors = model.on_memory_request(target, txn.direction, part.addr, part.len,
                                                txn.size, part.burst, txn.cache, txn.prot,
                                                txn.qos, txn.region, txn.trace, wbeats)
        assert not errors, errors
        model.on_memory_done(found)


def answer_read(model, tile, expect, target):
    errors = []
    txn = expect.txn
    for beat, addr in enumerate(txn_beat_addresses(txn)):
        errors += model.on_r(tile, txn.id, memory_data(target, addr), OKAY, int(beat == txn.len),
                             memory_rtrace(txn.trace, addr, txn.size), txn.idunq)
    return errors


# -----------------------------------------------------------------------------
# Responses and order at the subordinate port
# -----------------------------------------------------------------------------
def test_read_data_and_trace_from_memory_image():
    model = Reference(MESH)
    expect = model.issue(0, read(3, tile_address(1, 0x100, MESH), beats=9, trace=1, idunq=1))
    serve(model, 1, expect)
    assert answer_read(model, 0, expect, 1) == []
    assert model.outstanding() == []


def test_wrong_data_resp_and_last_are_caught():
    model = Reference(MESH)
    expect = model.issue(0, read(3, tile_address(1, 0x100, MESH), beats=2))
    serve(model, 1, expect)
    errors = model.on_r(0, 3, memory_data(1, 0x100) ^ 0xFF00, SLVERR, 1, 0, 1)
    text = " ".join(errors)
    assert "read data wrong" in text and "RRESP" in text and "RLAST" in text
    assert "RIDUNQ" in text


def test_same_id_reads_return_in_issue_order():
    model = Reference(MESH)
    first = model.issue(0, read(5, tile_address(1, 0x000, MESH)))
    model.issue(0, read(5, tile_address(2, 0x040, MESH)))
    errors = model.on_r(0, 5, memory_data(2, 0x040), OKAY, 1,
                        memory_rtrace(0, tile_address(2, 0x040, MESH), 5), 0)
    assert errors and "read data wrong" in errors[0]
    assert first.done


def test_interleaving_is_refused():
    model = Reference(MESH)
    model.issue(0, read(1, tile_address(1, 0x000, MESH), beats=2))
    model.issue(0, read(2, tile_address(1, 0x400, MESH), beats=2))
    model.on_r(0, 1, memory_data(1, 0x000), OKAY, 0, 0, 0)
    errors = model.on_r(0, 2, memory_data(1, 0x400), OKAY, 0, 0, 0)
    assert "interleaved" in errors[0]


def test_unexpected_ids_are_reported():
    model = Reference(MESH)
    assert "no read" in model.on_r(0, 9, 0, OKAY, 1, 0, 0)[0]
    assert "no write" in model.on_b(0, 9, OKAY, 0, 0)[0]


def test_local_errors_answer_in_order_with_zero_data():
    model = Reference(MESH)
    decode = model.issue(0, read(4, (3 << 40) | 0x80, beats=3, trace=1))
    device = model.issue(0, write(4, tile_address(1, 0x0, MESH), [1] * 6, cache=0x0, trace=1))
    assert decode.error == DECERR and device.error == SLVERR
    for beat in range(3):
        assert model.on_r(0, 4, 0, DECERR, int(beat == 2), 1, 0) == []
    assert model.on_b(0, 4, SLVERR, 1, 0) == []
    assert model.regs[0].read(regs.CNT_DECODE) == 1
    assert model.regs[0].read(regs.CNT_UNSUPPORTED) == 1
    assert model.regs[0].read(regs.FIRST_ERR_INFO) == 4 | (1 << 8) | (1 << 31)


def test_error_page_gives_slverr_and_keeps_memory():
    model = Reference(MESH)
    addr = tile_address(1, ERROR_PAGE_OFFSET + 0x20, MESH)
    expect = model.issue(0, write(2, addr, [0x55] * 7))
    serve(model, 1, expect)
    assert model.on_b(0, 2, SLVERR, 0, 0) == []
    assert model.image.get(1, ERROR_PAGE_OFFSET + 0x20) == {initial_byte(1, ERROR_PAGE_OFFSET + 0x20)}


# -----------------------------------------------------------------------------
# Memory image
# -----------------------------------------------------------------------------
def test_narrow_write_with_strobes_updates_only_its_bytes():
    model = Reference(MESH)
    addr = tile_address(1, 0x203, MESH)
    expect = model.issue(0, write(1, addr, [0xAABBCCDD << 0, 0x11223344 << 32], size=2,
                                  strb=[0x8, 0x30]))
    serve(model, 1, expect)
    assert model.on_b(0, 1, OKAY, 0, 0) == []
    image = model.image
    assert image.get(1, 0x203) == {0xAA}
    assert image.get(1, 0x204) == {0x44} and image.get(1, 0x205) == {0x33}
    assert image.get(1, 0x206) == {initial_byte(1, 0x206)}


def test_fixed_write_keeps_the_last_beat():
    model = Reference(MESH)
    addr = tile_address(1, 0x300, MESH)
    expect = model.issue(0, write(1, addr, list(range(1, 13)), size=0, burst=FIXED,
                                  strb=[1] * 12))
    serve(model, 1, expect)
    model.on_b(0, 1, OKAY, 0, 0)
    assert model.image.get(1, 0x300) == {12}


def test_unordered_writes_leave_both_values_and_reads_see_pending_ones():
    model = Reference(MESH)
    addr = tile_address(1, 0x500, MESH)
    first = model.issue(0, write(1, addr, [0x01]))
    second = model.issue(2, write(1, addr, [0x02]))
    reader = model.issue(3, read(1, addr))
    assert reader.allowed[0x500] == {initial_byte(1, 0x500), 1, 2}
    serve(model, 1, first)
    serve(model, 1, second)
    model.on_b(2, 1, OKAY, 0, 0)
    model.on_b(0, 1, OKAY, 0, 0)
    assert model.image.get(1, 0x500) == {1, 2}


def test_same_id_writes_are_ordered():
    model = Reference(MESH)
    addr = tile_address(1, 0x600, MESH)
    first = model.issue(0, write(1, addr, [0x01]))
    second = model.issue(0, write(1, addr, [0x02]))
    serve(model, 1, first)
    model.on_b(0, 1, OKAY, 0, 0)
    serve(model, 1, second)
    model.on_b(0, 1, OKAY, 0, 0)
    assert model.image.get(1, 0x600) == {2}


def test_memory_mismatch_is_reported():
    model = Reference(MESH)
    expect = model.issue(0, write(1, tile_address(1, 0x700, MESH), [0x7]))
    serve(model, 1, expect)
    model.on_b(0, 1, OKAY, 0, 0)
    errors = model.memory_mismatches(1, lambda offset: 0x8)
    assert errors and "0x700" in errors[0]


def test_reset_makes_pending_bytes_uncertain():
    model = Reference(MESH)
    model.issue(0, write(1, tile_address(1, 0x800, MESH), [0x9]))
    model.reset()
    assert model.image.get(1, 0x800) == {initial_byte(1, 0x800), 9}
    assert model.outstanding() == []


# -----------------------------------------------------------------------------
# Fabric transactions at the tile memory
# -----------------------------------------------------------------------------
def test_memory_request_must_match_a_part():
    model = Reference(MESH)
    model.issue(0, read(1, tile_address(1, 0x100, MESH), beats=16))
    found, errors = model.on_memory_request(1, READ, tile_address(1, 0x100, MESH), 7, 5, INCR,
                                            0x3, 0, 0, 0, 0)
    assert found is None and "matches no" in errors[0]
    found, errors = model.on_memory_request(1, READ, tile_address(1, 0x2C0, MESH), 1, 5, INCR,
                                            0x3, 0, 0, 0, 0)
    assert found is not None and errors == []


def test_write_part_data_must_match():
    model = Reference(MESH)
    expect = model.issue(0, write(1, tile_address(1, 0x100, MESH), [5, 6]))
    bad = [(5, (1 << 32) - 1, 0), (7, (1 << 32) - 1, 0)]
    found, errors = model.on_memory_request(1, WRITE, expect.txn.addr, 1, 5, INCR, 0x3, 0, 0, 0,
                                            0, bad)
    assert found is None


def test_device_order_hazard_is_caught():
    model = Reference(MESH)
    first = model.issue(0, write(1, tile_address(1, 0x100, MESH), [1], cache=0x0))
    second = model.issue(0, write(1, tile_address(1, 0x900, MESH), [2], cache=0x0))
    part = second.parts[0].part
    found, errors = model.on_memory_request(1, WRITE, part.addr, part.len, 5, INCR, 0x0, 0, 0,
                                            0, 0, [(2, (1 << 32) - 1, 0)])
    assert errors and "hazard" in errors[0]


def test_same_page_hazard_only_for_same_id_and_node():
    model = Reference(MESH)
    model.issue(0, read(1, tile_address(1, 0x100, MESH)))
    other_id = model.issue(0, read(2, tile_address(1, 0x140, MESH)))
    other_page = model.issue(0, read(1, tile_address(1, 0x1100, MESH)))
    for expect in (other_id, other_page):
        part = expect.parts[0].part
        found, errors = model.on_memory_request(1, READ, part.addr, part.len, 5, INCR, 0x3, 0,
                                                0, 0, 0)
        assert errors == []
    same_page = model.issue(0, read(1, tile_address(1, 0x180, MESH)))
    part = same_page.parts[0].part
    found, errors = model.on_memory_request(1, READ, part.addr, part.len, 5, INCR, 0x3, 0, 0, 0,
                                            0)
    assert errors and "hazard" in errors[0]


def test_fixed_write_parts_wait_for_the_previous_response():
    model = Reference(MESH)
    expect = model.issue(0, write(1, tile_address(1, 0x40, MESH), list(range(10)), burst=FIXED))
    txn = expect.txn
    beats = [(txn.wdata[k], txn.wstrb[k], 0) for k in range(5, 10)]
    found, errors = model.on_memory_request(1, WRITE, txn.addr, 4, 5, FIXED, 0x3, 0, 0, 0, 0,
                                            beats)
    assert errors and "FIXED" in errors[0]


def test_b_before_all_parts_answered_is_caught():
    model = Reference(MESH)
    model.issue(0, write(1, tile_address(1, 0x0, MESH), list(range(8))))
    errors = model.on_b(0, 1, OKAY, 0, 0)
    assert errors and "before the memory answered" in errors[0]


def test_cut_of_every_sent_transaction_is_registered():
    model = Reference(MESH)
    expect = model.issue(0, read(1, tile_address(1, 0x0, MESH), beats=256, size=2))
    assert len(expect.parts) == len(cut(expect.txn)) == 37


def test_write_order_is_checked_at_aw():
    model = Reference(MESH)
    model.issue(0, write(1, tile_address(1, 0x100, MESH), [1], cache=0x0))
    second = model.issue(0, write(1, tile_address(1, 0x900, MESH), [2], cache=0x0))
    errors = model.precheck_write(1, second.txn.addr, 0, 5, INCR, 0x0, 0, 0, 0, 0)
    assert errors and "hazard" in errors[0]


def test_reset_in_a_fixed_write_allows_every_part_value():
    model = Reference(MESH)
    model.issue(0, write(1, tile_address(1, 0x900, MESH), [1, 2, 3, 4, 5, 6, 7], size=0,
                         burst=FIXED, strb=[1] * 7))
    reader = model.issue(2, read(1, tile_address(1, 0x900, MESH)))
    assert reader.allowed[0x900] == {initial_byte(1, 0x900), 1, 2, 3, 4, 5, 6, 7}
    model.reset()
    assert model.image.get(1, 0x900) == {initial_byte(1, 0x900), 1, 2, 3, 4, 5, 6, 7}

# =============================================================================
# test_model_regulation.py : regulation table, held changes and throttle
# =============================================================================

from sw_model.regulation import Regulation, StateWord, reset_word
from sw_model.routing import MODE_THB, MODE_TRB

MZ = 4
T_L = 600
T_S = 500
HOT = 700
COOL = 400
MID = 550


def controller():
    reg = Regulation(MZ)
    assert reg.write_thresholds(T_L, T_S)
    return reg


def confirm(reg):
    reg.confirm()
    return reg.apply_held()


def test_reset_state():
    reg = Regulation(MZ)
    assert reg.word() == reset_word(MZ)
    assert reg.word() == StateWord(MODE_TRB, MZ, 0, 1, 0, 0x3FF, 64)


def test_state_word_packing():
    word = StateWord(1, 3, 1, 0, 1, 0x2A5, 0x81)
    assert StateWord.unpack(word.pack()) == word
    assert word.pack() >> 24 == 1
    assert word.pack() & 0xFF == 0x81


def test_escalation_to_throttle():
    reg = controller()
    assert reg.sample(HOT).applied
    assert (reg.mode, reg.lth, reg.epoch, reg.drained) == (MODE_THB, MZ - 1, 1, 0)
    for expected_lth in range(MZ - 2, -1, -1):
        confirm(reg)
        result = reg.sample(HOT)
        assert result.applied and reg.lth == expected_lth
    confirm(reg)
    result = reg.sample(HOT)
    assert not result.applied and result.throttle_set and reg.throttle == 1
    assert reg.state_changes == MZ
    assert (reg.mode, reg.lth) == (MODE_THB, 0)


def test_recovery_pops_above_top_then_tr_b():
    reg = controller()
    reg.sample(HOT)
    confirm(reg)
    reg.sample(HOT)
    confirm(reg)
    result = reg.sample(COOL)
    assert result.applied and (reg.mode, reg.lth) == (MODE_THB, MZ)
    confirm(reg)
    result = reg.sample(COOL)
    assert result.applied and (reg.mode, reg.lth) == (MODE_TRB, MZ)
    confirm(reg)
    result = reg.sample(COOL)
    assert not result.applied and (reg.mode, reg.lth) == (MODE_TRB, MZ)


def test_middle_band_holds():
    reg = controller()
    reg.sample(HOT)
    confirm(reg)
    before = reg.word()
    assert not reg.sample(MID).applied
    assert not reg.sample(T_L).applied
    assert not reg.sample(T_S).applied
    assert reg.word() == before


def test_hot_while_unconfirmed_stalls():
    reg = controller()
    reg.sample(HOT)
    result = reg.sample(HOT)
    assert result.drain_stall and reg.throttle == 1 and not result.applied
    assert (reg.mode, reg.lth, reg.epoch) == (MODE_THB, MZ - 1, 1)
    assert reg.held is None


def test_held_change_applied_after_confirmation():
    reg = controller()
    reg.sample(HOT)
    result = reg.sample(COOL)
    assert result.held and not result.applied
    assert reg.held == (MODE_THB, MZ)
    assert reg.epoch == 1
    assert confirm(reg)
    assert (reg.mode, reg.lth, reg.epoch, reg.drained) == (MODE_THB, MZ, 0, 0)


def test_held_change_dropped_when_equal():
    reg = controller()
    reg.sample(HOT)
    confirm(reg)
    reg.sample(COOL)
    assert (reg.mode, reg.lth) == (MODE_THB, MZ)
    changes = reg.state_changes
    reg.held = (MODE_THB, MZ)
    assert not confirm(reg)
    assert reg.state_changes == changes


def test_latest_held_change_kept():
    reg = controller()
    reg.sample(HOT)
    confirm(reg)
    reg.sample(HOT)
    reg.sample(COOL)
    reg.sample(HOT)
    reg.sample(COOL)
    assert reg.held == (MODE_THB, MZ)
    assert reg.throttle == 0


def test_cool_clears_throttle_without_flip():
    reg = controller()
    for _ in range(MZ):
        reg.sample(HOT)
        confirm(reg)
    reg.sample(HOT)
    assert reg.throttle == 1
    epoch = reg.epoch
    result = reg.sample(COOL)
    assert result.throttle_cleared
    assert reg.epoch != epoch


def test_threshold_writes_refused():
    reg = controller()
    assert not reg.write_thresholds(500, 500)
    assert not reg.write_thresholds(400, 500)
    assert (reg.t_l, reg.t_s) == (T_L, T_S)


def test_word_change_checks():
    from sw_model.regulation import check_word_change

    base = reset_word(MZ)
    flip = base._replace(mode=MODE_THB, lth=MZ - 1, epoch=1, drained=0)
    assert check_word_change(base, flip, MZ) == []
    assert check_word_change(flip, flip._replace(drained=1), MZ) == []
    skip = base._replace(mode=MODE_THB, lth=1, epoch=1, drained=0)
    assert any("not a move" in p for p in check_word_change(base, skip, MZ))
    early = flip._replace(lth=MZ - 2, epoch=0)
    assert any("unconfirmed" in p for p in check_word_change(flip, early, MZ))
    stuck = base._replace(mode=MODE_THB, lth=MZ - 1, drained=0)
    assert any("without an epoch flip" in p for p in check_word_change(base, stuck, MZ))


def test_model_moves_pass_the_word_check():
    from sw_model.regulation import check_word_change

    reg = controller()
    samples = [HOT, HOT, MID, HOT, COOL, COOL, HOT, HOT, HOT, HOT, HOT, COOL, COOL, COOL]
    for sample in samples:
        old = reg.word()
        reg.sample(sample)
        assert check_word_change(old, reg.word(), MZ) == []
        old = reg.word()
        reg.confirm()
        assert check_word_change(old, reg.word(), MZ) == []
        old = reg.word()
        reg.apply_held()
        assert check_word_change(old, reg.word(), MZ) == []

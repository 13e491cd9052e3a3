# =============================================================================
# test_model_flow.py : sending rule and admission figures of the model
# =============================================================================

import pytest

from sw_model.flow import (
    VC_SLOTS,
    admission_period,
    free_count,
    source_starts,
    transient_gaps,
    transient_period,
    transient_rate,
    transient_times,
)


def periods(starts):
    return {b - a for a, b in zip(starts[1:], starts[2:])}


def test_free_count_limits():
    assert free_count(0, 0) == VC_SLOTS
    assert free_count(0, VC_SLOTS) == 2
    assert free_count(2, VC_SLOTS) == 0
    assert free_count(5, 5) == 0
    assert free_count(3, 0, thermal_en=False) == 5


@pytest.mark.parametrize("length", range(2, 9))
def test_whole_packet_period(length):
    assert periods(source_starts(length, True)) == {admission_period(length)}


@pytest.mark.parametrize("length", range(2, 9))
def test_class1_streams(length):
    assert periods(source_starts(length, False)) == {length}


def test_eight_beats_every_twelve_cycles():
    assert admission_period(8) == 12


@pytest.mark.parametrize("length", range(2, 9))
def test_transient_period(length):
    assert transient_period(length) == 5 * length // 2 + 1


def test_transient_eight_flit_stream():
    times = transient_times(8)
    assert transient_gaps(8) == [1, 4, 1, 4, 1, 4, 1, 5]
    assert {times[n + 8] - times[n] for n in range(len(times) - 8)} == {21}
    assert transient_rate() == pytest.approx(8 / 21)

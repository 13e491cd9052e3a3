# =============================================================================
# test_model_thermal.py : thermal plant against Eq. (1) and (2)
# =============================================================================

import pytest

from sw_model.thermal import ThermalPlant


def test_idle_column_matches_equations():
    plant = ThermalPlant((1, 1, 4), t_amb=40.0, g_hs=2.0, g_inter=4.0, p_static=1.0)
    temp = plant.steady_state()
    assert temp[0] == pytest.approx(40.0 + 4 * 1.0 / 2.0)
    assert temp[1] == pytest.approx(temp[0] + 3 / 4.0)
    assert temp[2] == pytest.approx(temp[1] + 2 / 4.0)
    assert temp[3] == pytest.approx(temp[2] + 1 / 4.0)


def test_top_layer_hottest_and_traffic_heats():
    plant = ThermalPlant((2, 2, 4))
    idle = plant.steady_state()
    assert all(idle[plant.index(0, 0, z)] < idle[plant.index(0, 0, z + 1)] for z in range(3))
    plant.set_activity([1.0] * 16)
    busy = plant.steady_state()
    assert all(b > i for b, i in zip(busy, idle))


def test_moving_traffic_down_cools_the_top():
    mesh = (1, 1, 4)
    top = ThermalPlant(mesh)
    top.set_activity([0.0, 0.0, 0.0, 1.0])
    bottom = ThermalPlant(mesh)
    bottom.set_activity([1.0, 0.0, 0.0, 0.0])
    assert bottom.steady_state()[3] < top.steady_state()[3]


def test_first_order_lag():
    plant = ThermalPlant((1, 1, 2), tau=1000.0)
    start = list(plant.temp)
    plant.set_activity([2.0, 2.0])
    target = plant.steady_state()
    plant.advance(1000)
    for s, t, now in zip(start, target, plant.temp):
        assert now == pytest.approx(s + (t - s) * 0.6321205588, rel=1e-6)


def test_codes_saturate():
    plant = ThermalPlant((1, 1, 1), code_per_degree=4.0)
    assert plant.code(-5.0) == 0
    assert plant.code(50.0) == 200
    assert plant.code(1000.0) == 0x3FF

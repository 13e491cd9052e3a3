# =============================================================================
# test_model_cdg.py : deadlock freedom and path bound of every routing state
# =============================================================================

import multiprocessing

import pytest

from sw_model.cdg import analyze_state, describe_cycle, summary
from sw_model.routing import MODE_TRB, RoutingState, all_states

PRODUCT_MESH = (8, 8, 4)
WORKERS = 3


def _states(mz):
    # Tr_B ignores the non-minimal option, so it is analyzed once
    return [s for s in all_states(mz) if not (s.mode == MODE_TRB and not s.nonminimal)]


def _analyze(args):
    state, mesh = args
    return analyze_state(state, mesh)


@pytest.fixture(scope="module")
def product_reports():
    jobs = [(state, PRODUCT_MESH) for state in _states(PRODUCT_MESH[2])]
    with multiprocessing.Pool(WORKERS) as pool:
        reports = pool.map(_analyze, jobs)
    for report in reports:
        print(summary(report))
    return {report.state: report for report in reports}


@pytest.mark.parametrize("state", _states(PRODUCT_MESH[2]), ids=lambda s: s.label())
def test_product_state(product_reports, state):
    report = product_reports[state]
    assert report.channels > 0 and report.dependencies > 0
    assert not report.problems, "\n".join(report.problems[:10])
    assert report.cycle is None, "cycle in %s:\n%s" % (state.label(), describe_cycle(report.cycle))
    assert report.longest_excess <= 0


@pytest.mark.parametrize("mesh", [(2, 2, 2), (4, 4, 4), (3, 5, 3)])
def test_test_meshes(mesh):
    for state in _states(mesh[2]):
        report = analyze_state(state, mesh)
        assert not report.problems, "\n".join(report.problems[:10])
        assert report.cycle is None, describe_cycle(report.cycle)


def test_cycle_detection_finds_a_planted_turn():
    """A fully adaptive minimal function has cycles; the check must see one."""
    import sw_model.cdg as cdg
    from sw_model import routing

    def adaptive(cur, src, dst, mode, lth, mz, nonminimal=True):
        ports = set()
        for axis, (plus, minus) in enumerate(((routing.EAST, routing.WEST),
                                              (routing.NORTH, routing.SOUTH),
                                              (routing.UP, routing.DOWN))):
            if dst[axis] > cur[axis]:
                ports.add(plus)
            elif dst[axis] < cur[axis]:
                ports.add(minus)
        return frozenset(ports or {routing.LOCAL})

    original = cdg.route
    cdg.route = adaptive
    try:
        report = analyze_state(RoutingState(MODE_TRB, 2, True), (3, 3, 2))
    finally:
        cdg.route = original
    assert report.cycle is not None
    assert report.cycle[0].before == report.cycle[-1].after

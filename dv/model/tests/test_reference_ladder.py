"""Ladder and work-order self-checks"""

import numpy as np
import pytest

from nspmodel.ladder import decimate, ladder_levels, work_order


def test_levels_are_exact_sums():
    rng = np.random.default_rng(1)
    weights = (rng.random((64, 8)) < 0.7).astype(int)
    values = np.where(weights == 1, rng.integers(-128, 128, size=(64, 8)), 0)
    levels = ladder_levels(values, weights)
    assert [level[0].shape[1] for level in levels] == [8, 4, 2]
    for level, (level_values, level_weights) in enumerate(levels):
        span = 1 << level
        for k in range(8 >> level):
            window = slice(k * span, (k + 1) * span)
            assert np.array_equal(level_values[:, k], values[:, window].sum(axis=1))
            assert np.array_equal(level_weights[:, k], weights[:, window].sum(axis=1))
    assert levels[1][0].min() >= -256 and levels[2][0].max() <= 508

    # Check a level's counts are the same at every level
    assert np.array_equal(levels[2][1].sum(axis=1), weights.sum(axis=1))


def test_decimate_keeps_flagged_at_zero():
    values = np.array([[5, 0, 0, 0, -3, 7, 0, 0]])
    weights = np.array([[1, 0, 0, 0, 1, 1, 0, 0]])
    pair_values, pair_weights = decimate(values, weights)
    assert pair_values.tolist() == [[5, 0, 4, 0]]
    assert pair_weights.tolist() == [[1, 0, 2, 0]]


@pytest.mark.parametrize("span", [8, 16, 32])
def test_work_order(span):
    beams = [0, 2, 3]
    grains = span // 8
    order = work_order(beams, span, 5)
    expected = []
    for beam in beams:
        for grain in range(5 * grains, 6 * grains):
            for level in range(3):
                expected.append((level, beam, grain))
    assert order == expected

    # Check every grain's three levels leave together, level 0 first
    for start in range(0, len(order), 3):
        assert [level for level, _, _ in order[start:start + 3]] == [0, 1, 2]

"""Spans of far-engine word errors against the transform"""

import numpy as np
import pytest

from nspmodel.config import NEAR_STAGES
from nspmodel.errlog import far_word_span, pair_word_span, window_span
from nspmodel.fdmt import PoisonedReadTransform, Transform, item_samples
from nspmodel.plan import compute_plan

SHAPES = [(256, 64), (512, 128), (1024, 256)]
POISON_ITEM = 3


def last_changed_item(plan, level, poison, items, seed):
    """The last item whose final rows differ from an error-free run, or None."""
    rng = np.random.default_rng(seed)
    clean = Transform(plan, level)
    poisoned = PoisonedReadTransform(plan, level)
    samples = item_samples(level)
    limit = 1 << (7 + level)
    last = None
    for item in range(items):
        values = rng.integers(-limit, limit, size=(plan.channels, samples))
        counts = rng.integers(1, 9, size=plan.channels)
        if item == POISON_ITEM:
            poisoned.buffer_poison = poison
        want_rows, want_counts = clean.step(values, counts)
        got_rows, got_counts = poisoned.step(values, counts)
        if not (np.array_equal(want_rows, got_rows) and np.array_equal(want_counts, got_counts)):
            last = item
    return last


@pytest.mark.parametrize("channels,delay", SHAPES)
@pytest.mark.parametrize("level", [0, 1, 2])
def test_stage_buffer_span_covers_every_changed_item(channels, delay, level):
    """A row lost at each far stage changes no final row after the span's history part."""
    plan = compute_plan(channels, delay, 1500.0, 1200.0)
    rng = np.random.default_rng(channels + level)
    for stage in range(NEAR_STAGES + 1, plan.stages + 1):
        later = plan.stages - stage
        reach = far_word_span(level, delay, later) - window_span(level)
        found = []

        # Lose low halves, which the merge always reads, and high halves, which it reads from
        # the stage buffer only at lags inside the item
        for trial in range(4):
            subband = 2 * int(rng.integers(0, plan.channels >> stage)) + trial % 2
            low = int(plan.low_row[level][stage - 1][subband]) if level else 0
            row = int(rng.integers(low, int(plan.max_row[stage - 1][subband]) + 1))
            if trial % 2 == 0:
                row = low
            last = last_changed_item(plan, level, (stage, subband, row),
                                     POISON_ITEM + reach + 4, seed=trial)
            if last is None:
                continue
            found.append(last - POISON_ITEM)
            assert last - POISON_ITEM <= reach, (
                f"stage {stage} subband {subband} row {row} changes item {last}, "
                f"{last - POISON_ITEM} after the poisoned one, past the bound of {reach}")
        print(f"{channels} channels, D = {delay}, level {level}, stage {stage}: "
              f"changed items reach {found} past the poisoned one, bound {reach}")
        assert found, f"no lost row of stage {stage - 1} changes a final row"


def test_span_values():
    """Spans of the smallest sizes and of the top size."""
    assert [window_span(level) for level in range(3)] == [31, 63, 127]
    assert far_word_span(0, 64, 0) == 31
    assert far_word_span(0, 64, 1) == 8 + 31
    assert far_word_span(0, 4096, 7) == (4095 + 49) // 8 + 31
    assert far_word_span(2, 4096, 1) == 2048 + 127
    assert pair_word_span(128, 128) == 64 + 127 - 1

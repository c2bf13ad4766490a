"""Plan self-checks"""

import numpy as np
import pytest

from nspmodel.plan import (FIT_STEPS, RATIO_ONE, compute_plan, entry_index, entry_words, high_half_lags,
                           ideal_tracks, pack_entry, pack_extent, plan_entries, plan_table,
                           replace_ratios, round_ratio, unpack_entry, unroll_tracks)

BAND = (1500.0, 1200.0)
SIZES = [(64, 64), (64, 256), (128, 128), (256, 256), (256, 1024), (512, 256), (1024, 256),
         (1024, 1024)]


def track_bound(stages):
    """Stated bound on a quantized track's distance from the ideal sweep, in samples.

    Each stage's split is rounded to a whole row, at most half a sample from
    its exact share, so a channel's offset can drift by half a sample per
    stage on its path.
    """
    return 0.5 * stages


@pytest.mark.parametrize("channels,delay", SIZES)
def test_tracks_follow_ideal_sweep(channels, delay):
    plan = compute_plan(channels, delay, *BAND)
    quantized = unroll_tracks(plan)
    ideal = ideal_tracks(channels, delay, *BAND)
    error = np.abs(quantized - ideal).max()
    print(f"{channels} channels, D {delay}: largest track error {error:.3f} samples")
    assert error <= track_bound(plan.stages)


@pytest.mark.parametrize("channels,delay", SIZES)
def test_tracks_are_monotonic(channels, delay):
    plan = compute_plan(channels, delay, *BAND)
    offsets = unroll_tracks(plan)

    # Check every channel's offset grows with the row
    assert np.all(np.diff(offsets, axis=0) >= 0)

    # Check lower channels never arrive earlier
    assert np.all(np.diff(offsets, axis=1) <= 0)

    # Check the bottom channel is the time reference
    assert np.all(offsets[:, -1] == 0)


@pytest.mark.parametrize("channels,delay", SIZES)
def test_last_row_spans_band(channels, delay):
    plan = compute_plan(channels, delay, *BAND)
    offsets = unroll_tracks(plan, rows=[delay - 1])[0]

    # Rebuild the top channel's own row along its all-high path
    row = delay - 1
    for stage in range(plan.stages, 0, -1):
        row = int(round_ratio(row, int(plan.ratio[stage][0])))
    assert offsets[0] + row == delay - 1

    # Check the top edge sits D - 1 samples before the bottom edge
    ideal = ideal_tracks(channels, delay, *BAND)[delay - 1]
    assert abs(offsets[0] - ideal[0]) <= track_bound(plan.stages)


@pytest.mark.parametrize("channels,delay", SIZES)
def test_rows_stay_in_plan(channels, delay):
    check_rows_stay_in_plan(compute_plan(channels, delay, *BAND))


def check_rows_stay_in_plan(plan):
    delay = plan.delay
    low_row = delay // 2

    # Walk every final row down and check each subband row against its entry
    for levels, first in ((0, 0), (1, low_row), (2, low_row)):
        rows = np.arange(first, delay)[:, None]
        for stage in range(plan.stages, 0, -1):
            assert np.all(rows <= plan.max_row[stage][None, :])
            assert np.all(rows >= plan.low_row[levels][stage][None, :])
            assert np.any(rows == plan.max_row[stage][None, :], axis=0).all()
            high = round_ratio(rows, plan.ratio[stage][None, :])
            next_rows = np.empty((rows.shape[0], rows.shape[1] * 2), dtype=np.int64)
            next_rows[:, 0::2] = high
            next_rows[:, 1::2] = rows - high
            rows = next_rows


def test_ratio_matches_band():
    channels = 256
    plan = compute_plan(channels, 256, *BAND, fit=False)
    fitted = compute_plan(channels, 256, *BAND)
    top, bottom = BAND
    width = (top - bottom) / channels
    for stage in (1, 4, plan.stages):
        size = 1 << stage
        for subband in (0, (channels >> stage) - 1):
            high_edge = top - subband * size * width
            middle = high_edge - size // 2 * width
            low_edge = high_edge - size * width
            share = (middle ** -2 - high_edge ** -2) / (low_edge ** -2 - high_edge ** -2)
            assert abs(plan.ratio[stage][subband] / RATIO_ONE - share) <= 0.5 / RATIO_ONE

            # Check the fitted ratio among the candidates of the share
            step = RATIO_ONE // (4 * FIT_STEPS * max(int(plan.max_row[stage][subband]), 1)) + 1
            offset = int(fitted.ratio[stage][subband]) - int(plan.ratio[stage][subband])
            assert offset % step == 0 and abs(offset) <= FIT_STEPS * step


def test_entry_packing():
    word = pack_entry(0xABCD, 0x1234 & 0x1FFF, 5, 6, 7, 8, 9, 3)

    # Build the expected word from the plan_entry_t field positions
    expected = (0xABCD | (0x1234 << 16) | (5 << 29) | (6 << 42) | (7 << 55) | (8 << 77)
                | (9 << 99) | (3 << 121))
    assert word == expected
    assert entry_words(word) == [expected & 0xFFFFFFFF, (expected >> 32) & 0xFFFFFFFF,
                                 (expected >> 64) & 0xFFFFFFFF, expected >> 96]
    assert unpack_entry(word)["base_level1"] == 8
    with pytest.raises(ValueError):
        pack_entry(1 << 16, 0, 0, 0)


def test_extent_entry():
    """The extent entry follows the merges and gives W_L and V_L at the plan_extent_t fields."""
    word = pack_extent((1, 2, 3), (4, 5, 6))
    assert word == 1 | 2 << 22 | 3 << 44 | 4 << 66 | 5 << 86 | 6 << 106
    with pytest.raises(ValueError):
        pack_extent((1 << 22, 0, 0), (0, 0, 0))
    plan = compute_plan(128, 256, *BAND)
    table = plan_table(plan)
    assert len(table) == 128 and table[:-1] == plan_entries(plan)
    for level in range(3):
        visits = sum(len(high_half_lags(plan, level, stage, subband))
                     for stage in range(1, 7) for subband in range(128 >> stage))
        assert table[-1] >> (22 * level) & ((1 << 22) - 1) == plan.near_words[level]
        assert table[-1] >> (66 + 20 * level) & ((1 << 20) - 1) == visits


def test_table_order():
    channels = 64
    plan = compute_plan(channels, 64, *BAND)
    entries = plan_entries(plan)
    assert len(entries) == channels - 1
    assert entry_index(channels, 1, 0) == 0
    assert entry_index(channels, plan.stages, 0) == channels - 2
    final = unpack_entry(entries[-1])
    assert final["max_row"] == 63 and final["low_row_level1"] == 32


@pytest.mark.parametrize("channels,delay", [(64, 64), (256, 256), (1024, 256), (1024, 1024)])
def test_history_layout(channels, delay):
    check_history_layout(compute_plan(channels, delay, *BAND))


def test_replaced_ratios():
    """Single ratios replaced in the f^-2 plan give a plan whose rows and layout follow them."""
    shares = compute_plan(512, 128, *BAND, fit=False)
    plan = replace_ratios(shares, {(8, 0): 48662, (8, 1): 60512})
    for stage in range(1, plan.stages + 1):
        expected = np.array(shares.ratio[stage])
        if stage == 8:
            expected[:] = [48662, 60512]
        assert np.array_equal(plan.ratio[stage], expected)
    assert [int(row) for row in plan.max_row[8]] == [53, 74]
    assert [int(row) for row in plan.max_row[7]] == [39, 14, 68, 6]
    assert [int(row) for row in plan.low_row[1][7]] == [20, 7, 34, 3]
    assert [int(ratio) for ratio in shares.ratio[8]] != [48662, 60512]
    check_rows_stay_in_plan(plan)
    check_history_layout(plan)


def check_history_layout(plan):
    channels = plan.channels
    stages = plan.stages

    # Recount each near merge's tail words from its rows
    for level in range(3):
        total = 0
        for stage in range(1, min(stages, 6) + 1):
            for subband in range(channels >> stage):
                assert plan.base[level][stage][subband] == total
                first = plan.low_row[level][stage][subband] if level else 0
                lags = {}
                for dt in range(first, plan.max_row[stage][subband] + 1):
                    high = (dt * int(plan.ratio[stage][subband]) + 32768) >> 16
                    key = 0 if stage == 1 else high
                    lags[key] = max(lags.get(key, 0), dt - high)
                total += sum((lag + 3) // 4 for lag in lags.values())
        assert plan.near_words[level] == total

    # Check far buffers are deep enough, minimal and do not overlap
    spans = []
    for stage in range(7, stages + 1):
        for subband in range(channels >> stage):
            depth_log2 = plan.depth_log2[stage][subband]
            needed = []
            for level in range(3):
                samples = 8 >> level
                first = plan.low_row[level][stage][subband] if level else 0
                top = plan.max_row[stage][subband]
                largest = top - ((top * int(plan.ratio[stage][subband]) + 32768) >> 16)
                lag_items = -(-largest // samples)
                assert (1 << (depth_log2 + level)) > lag_items + 1
                needed.append((1 << (depth_log2 - 1 + level)) > lag_items + 1)
                high_rows = (plan.max_row[stage - 1][2 * subband]
                             - (plan.low_row[level][stage - 1][2 * subband] if level else 0) + 1)
                groups = -(-high_rows // (3, 5, 4)[level])
                depth = (1 << (depth_log2 + level)) // (1, 1, 2)[level]
                base = int(plan.base[level][stage][subband])
                assert base % min(depth, 64) == 0, "far buffer base not aligned to its depth"
                spans.append((base, groups * depth, min(depth, 64)))
            assert depth_log2 == 0 or not all(needed)
    spans.sort()
    assert not spans or sum(plan.boxcar_beats) <= spans[0][0] < sum(plan.boxcar_beats) + spans[0][2]
    for (start, size, _), (next_start, _, alignment) in zip(spans, spans[1:]):
        assert start + size <= next_start < start + size + alignment
    fields = [unpack_entry(entry) for entry in plan_entries(plan)]
    assert all(field["depth_log2"] < 32 for field in fields)

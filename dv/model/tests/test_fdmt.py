"""Transform self-checks"""

import numpy as np
import pytest

from nspmodel.fdmt import Transform, item_samples
from nspmodel.plan import compute_plan, round_ratio, unroll_tracks
from nspmodel.tracks import nearest_item, row_counts, sum_along_tracks

BAND = (1500.0, 1200.0)


def random_level_data(rng, channels, samples, level, amplitude):
    """Random level samples with flagged inputs, and their weights."""
    weights = rng.integers(0, (1 << level) + 1, size=(channels, samples))
    values = rng.integers(-amplitude, amplitude + 1, size=(channels, samples))
    values[weights == 0] = 0
    return values, weights


def run_items(transform, values, weights):
    """Feed whole items and return the joined rows [delay, time] and counts [delay, items]."""
    samples = transform.samples
    items = values.shape[1] // samples
    rows, counts = [], []
    for item in range(items):
        window = slice(item * samples, (item + 1) * samples)
        item_rows, item_counts = transform.step(values[:, window], weights[:, window].sum(axis=1))
        rows.append(item_rows)
        counts.append(item_counts)
    return np.concatenate(rows, axis=1), np.stack(counts, axis=1)


def direct_sums(plan, values, weights, samples):
    """Sum every final row along its unrolled track, and run the weight plane row by row."""
    channels, length = values.shape
    offsets = unroll_tracks(plan)
    pad = int(offsets.max()) + 1
    padded = np.concatenate([np.zeros((channels, pad), dtype=np.int64), values], axis=1)
    channel = np.arange(channels)[None, :]
    time = np.arange(length)[:, None]
    rows = np.stack([padded[channel, pad + time - offsets[dt][None, :]].sum(axis=1)
                     for dt in range(plan.delay)])
    item_counts = weights.reshape(channels, -1, samples).sum(axis=2)
    return rows, row_counts(plan, item_counts, samples)


@pytest.mark.parametrize("channels", [64, 256, 1024])
@pytest.mark.parametrize("delay", [64, 256])
@pytest.mark.parametrize("level", [0, 1, 2])
def test_rows_equal_track_sums(channels, delay, level):
    rng = np.random.default_rng(channels * 7 + delay + level)
    plan = compute_plan(channels, delay, *BAND)
    samples = item_samples(level)
    items = delay // samples + 5
    amplitude = 127 << level
    values, weights = random_level_data(rng, channels, items * samples, level, amplitude)

    # Keep far sums inside 16 bits so the exact check applies
    if channels > 64:
        values = values // (channels // 64)

    transform = Transform(plan, level)
    rows, counts = run_items(transform, values, weights)
    expected_rows, expected_counts = direct_sums(plan, values, weights, samples)

    # Check the lags cover less than, exactly and more than one item
    lags = unroll_tracks(plan)
    assert lags[lags > 0].min() < samples and (lags == samples).any() and lags.max() > samples

    assert transform.saturations == 0
    assert np.array_equal(rows, expected_rows)
    assert np.array_equal(counts, expected_counts)
    print(f"{channels} channels, D {delay}, level {level}: {items} items match their tracks")


def lost_grain_weights(rng, channels, grains, lost_grain, lost_packets):
    """Input weights [channels, samples] with one whole grain lost on every channel and some
    single packets (32 channels by one grain) lost elsewhere, as packet loss gives them."""
    weights = np.ones((channels, grains * 8), dtype=np.int64)
    weights[:, lost_grain * 8:(lost_grain + 1) * 8] = 0
    for _ in range(lost_packets):
        group = rng.integers(channels // 32)
        grain = rng.integers(grains)
        weights[32 * group:32 * (group + 1), grain * 8:(grain + 1) * 8] = 0
    return weights


@pytest.mark.parametrize("level", [0, 1, 2])
def test_lost_grain_never_raises_count(level):
    """A row's count for an item is never below 8 >> L times the valid samples of any of the
    item's level samples, so no width's count is below the samples its window reads. The
    level-0 case checks rows 0 to 64 and the upper levels their searched rows."""
    channels, delay, grains, lost_grain = 256, 128, 40, 20
    rng = np.random.default_rng(40 + level)
    plan = compute_plan(channels, delay, *BAND)
    samples = item_samples(level)
    weights = lost_grain_weights(rng, channels, grains, lost_grain, lost_packets=6)
    level_weights = weights.reshape(channels, -1, 1 << level).sum(axis=2)
    values = np.where(level_weights > 0, rng.integers(-20, 21, size=level_weights.shape), 0)
    rows = range(65) if level == 0 else range(delay // 2, delay)
    print(f"level {level}: grain {lost_grain} lost on every channel, 6 packets lost, "
          f"rows {rows.start} to {rows.stop - 1}")

    transform = Transform(plan, level)
    _, counts = run_items(transform, values, level_weights)
    valid = sum_along_tracks(unroll_tracks(plan), level_weights, rows)
    peak = valid.reshape(len(rows), grains, samples).max(axis=2)
    short = np.argwhere(counts[list(rows)] < samples * peak)
    assert not len(short), (f"{len(short)} row items count fewer samples than they read, first "
                            f"row {rows[short[0][0]]} item {short[0][1]}")

    # Check that the nearest-item rule fails the same bound, so the case reaches the hazard
    item_counts = weights.reshape(channels, grains, 8).sum(axis=2)
    nearest = row_counts(plan, item_counts, samples, nearest_item)[list(rows)]
    raised = np.count_nonzero(nearest < samples * peak)
    print(f"{raised} row items would count too few samples with the nearest item's count")
    if level == 0:
        assert raised, "the nearest-item rule meets the bound too, so the case tests nothing"


def test_prime_start_clears_history():
    rng = np.random.default_rng(5)
    plan = compute_plan(256, 64, *BAND)
    samples = item_samples(0)
    values, weights = random_level_data(rng, 256, 24 * samples, 0, 20)
    transform = Transform(plan, 0)
    run_items(transform, values[:, :12 * samples], weights[:, :12 * samples])

    # Restart at item 12 and compare with a record that is empty before it
    transform.reset()
    rows, counts = run_items(transform, values[:, 12 * samples:], weights[:, 12 * samples:])
    values[:, :12 * samples] = 0
    weights[:, :12 * samples] = 0
    expected_rows, expected_counts = direct_sums(plan, values, weights, samples)
    assert np.array_equal(rows, expected_rows[:, 12 * samples:])
    assert np.array_equal(counts, expected_counts[:, 12:])


def shifted_record(plan, values, weights, samples, level, far_shift):
    """Run the recursion over the whole record, row by row, as a second model.

    Far stages halve with NumPy's round-half-even when their bit is set and
    clip to 16 bits. Returns final rows, final counts and the clipped sample
    count.
    """
    channels, length = values.shape
    item_counts = weights.reshape(channels, -1, samples).sum(axis=2)
    stage_rows = [{0: values[channel].astype(np.int64)} for channel in range(channels)]
    stage_counts = [{0: item_counts[channel].astype(np.int64)} for channel in range(channels)]
    clipped = 0
    for stage in range(1, plan.stages + 1):
        merged_rows, merged_counts = [], []
        far_stage = stage - 7
        halve = far_stage >= 0 and (far_shift >> (8 * level + far_stage)) & 1
        for subband in range(channels >> stage):
            high_rows, low_rows = stage_rows[2 * subband], stage_rows[2 * subband + 1]
            high_counts, low_counts = stage_counts[2 * subband], stage_counts[2 * subband + 1]
            rows, counts = {}, {}
            for dt in range(int(plan.max_row[stage][subband]) + 1):
                dt_high = int(round_ratio(dt, int(plan.ratio[stage][subband])))
                dt_low = dt - dt_high
                key_high = 0 if stage == 1 else dt_high
                key_low = 0 if stage == 1 else dt_low
                delayed = np.concatenate([np.zeros(dt_low, dtype=np.int64),
                                          high_rows[key_high]])[:length]
                total = low_rows[key_low] + delayed
                if far_stage >= 0:
                    if halve:
                        total = np.round(total / 2.0).astype(np.int64)
                    limited = np.minimum(np.maximum(total, -32768), 32767)
                    if dt >= plan.low_row[level][stage][subband]:
                        clipped += int((limited != total).sum())
                    total = limited
                rows[dt] = total
                high_count = high_counts[key_high]
                near = np.concatenate([np.zeros(dt_low // samples, dtype=np.int64),
                                       high_count])[:len(high_count)]
                far = np.concatenate([np.zeros(-(-dt_low // samples), dtype=np.int64),
                                      high_count])[:len(high_count)]
                counts[dt] = low_counts[key_low] + np.maximum(near, far)
            merged_rows.append(rows)
            merged_counts.append(counts)
        stage_rows, stage_counts = merged_rows, merged_counts
    final_rows = np.stack([stage_rows[0][dt] for dt in range(plan.delay)])
    final_counts = np.stack([stage_counts[0][dt] for dt in range(plan.delay)])
    return final_rows, final_counts, clipped


@pytest.mark.parametrize("channels,delay", [(256, 64), (1024, 64)])
@pytest.mark.parametrize("level", [1, 2])
@pytest.mark.parametrize("far_shift_bits", [0b0000, 0b0001, 0b0110, 0b1111])
def test_far_shift_and_saturation(channels, delay, level, far_shift_bits):
    rng = np.random.default_rng(channels + level * 16 + far_shift_bits)
    plan = compute_plan(channels, delay, *BAND)
    samples = item_samples(level)
    items = delay // samples + 4
    values, weights = random_level_data(rng, channels, items * samples, level, 127 << level)

    # Bias the data so sums reach the 16-bit limit
    values = np.where(weights > 0, np.abs(values) // 2 + (100 << level), 0)

    far_shift = far_shift_bits << (8 * level)
    transform = Transform(plan, level, far_shift)
    rows, counts = run_items(transform, values, weights)
    expected_rows, expected_counts, clipped = shifted_record(plan, values, weights, samples,
                                                             level, far_shift)
    print(f"{channels} channels, level {level}, shift bits {far_shift_bits:04b}: "
          f"{clipped} saturated samples")
    assert np.array_equal(rows, expected_rows)
    assert np.array_equal(counts, expected_counts)
    assert transform.saturations == clipped
    if far_shift_bits == 0:
        assert clipped > 0

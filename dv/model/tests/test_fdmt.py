"""Transform self-checks"""

import numpy as np
import pytest

from nspmodel.fdmt import Transform, item_samples
from nspmodel.plan import compute_plan, round_ratio, unroll_tracks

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
    """Sum every final row along its unrolled track, samples and item counts."""
    channels, length = values.shape
    offsets = unroll_tracks(plan)
    item_offsets = unroll_tracks(plan, items_of=samples)
    pad = int(offsets.max()) + 1
    padded = np.concatenate([np.zeros((channels, pad), dtype=np.int64), values], axis=1)
    item_counts = weights.reshape(channels, -1, samples).sum(axis=2)
    items = item_counts.shape[1]
    item_pad = int(item_offsets.max()) + 1
    padded_counts = np.concatenate([np.zeros((channels, item_pad), dtype=np.int64), item_counts],
                                   axis=1)
    channel = np.arange(channels)[None, :]
    time = np.arange(length)[:, None]
    grain = np.arange(items)[:, None]
    rows = np.stack([padded[channel, pad + time - offsets[dt][None, :]].sum(axis=1)
                     for dt in range(plan.delay)])
    counts = np.stack([padded_counts[channel, item_pad + grain - item_offsets[dt][None, :]]
                       .sum(axis=1) for dt in range(plan.delay)])
    return rows, counts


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
                item_delay = int(np.floor(dt_low / samples + 0.5))
                counts[dt] = low_counts[key_low] + np.concatenate(
                    [np.zeros(item_delay, dtype=np.int64), high_counts[key_high]])[:len(
                        high_counts[key_high])]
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

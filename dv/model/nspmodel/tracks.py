"""Integer track sums"""

import numpy as np

from .plan import round_ratio, unroll_tracks


def delayed(series, items):
    """Series delayed by whole items, zero before its start."""
    return np.concatenate([np.zeros(items, dtype=np.int64), series])[:len(series)]


def touched_items(high, dt_low, samples):
    """The larger of the high half's counts of items g - floor(dt_low / n) and g - ceil(dt_low / n),
    the two items that its window touches."""
    return np.maximum(delayed(high, dt_low // samples), delayed(high, -(-dt_low // samples)))


def nearest_item(high, dt_low, samples):
    """The high half's count of the item nearest its lag, the rule before lost grains."""
    return delayed(high, (2 * dt_low + samples) // (2 * samples))


def row_counts(plan, item_counts, samples, high_count=touched_items):
    """Final-row counts [delay, items] from channel item counts [channels, items].

    Runs the weight plane of the Transform section over the whole record, one row at a time.
    high_count picks the count that a merge takes from its high half.
    """
    channels = item_counts.shape[0]
    stage_counts = [{0: item_counts[channel].astype(np.int64)} for channel in range(channels)]
    for stage in range(1, plan.stages + 1):
        merged = []
        for subband in range(channels >> stage):
            high_counts, low_counts = stage_counts[2 * subband], stage_counts[2 * subband + 1]
            counts = {}
            for dt in range(int(plan.max_row[stage][subband]) + 1):
                dt_high = int(round_ratio(dt, int(plan.ratio[stage][subband])))
                dt_low = dt - dt_high
                high = high_counts[0 if stage == 1 else dt_high]
                low = low_counts[0 if stage == 1 else dt_low]
                counts[dt] = low + high_count(high, dt_low, samples)
            merged.append(counts)
        stage_counts = merged
    return np.stack([stage_counts[0][dt] for dt in range(plan.delay)])


def sum_along_tracks(offsets, data, rows):
    """Sum of data [channels, time] along each given row's track, shape [rows, time].

    offsets is the unrolled track of every row. With level-sample weights as data the sum is
    the valid input samples behind each level sample of the row. Data before the record's
    start count as 0."""
    channels, length = data.shape
    channel = np.arange(channels)[None, :]
    time = np.arange(length)[:, None]
    valid = []
    for dt in rows:
        source = time - offsets[dt][None, :]
        taken = np.where(source >= 0, data[channel, np.maximum(source, 0)], 0)
        valid.append(taken.sum(axis=1))
    return np.stack(valid)


def track_rows(plan, values):
    """Final rows [delay, time] as the sum of every channel's samples along its unrolled track,
    from level samples [channels, time], zero before the record's start."""
    return sum_along_tracks(unroll_tracks(plan), values, range(plan.delay))

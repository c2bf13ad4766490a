"""Integer transform"""

import numpy as np

from .config import GRAIN_SAMPLES, NEAR_STAGES, ROW_SAMPLE_BITS

ROW_MAX = (1 << (ROW_SAMPLE_BITS - 1)) - 1
ROW_MIN = -(1 << (ROW_SAMPLE_BITS - 1))


def item_samples(level):
    """Samples of one work item at a level: 8, 4 or 2."""
    return GRAIN_SAMPLES >> level


def item_lags(dt_low, samples):
    """Items that the high half's window touches, as lags (floor and ceiling of dt_low / samples).

    Follows "Weight plane" in the Transform section of the Novara-SPS
    specification. The two lags are equal when dt_low is a whole number of items.
    """
    return dt_low // samples, -(-dt_low // samples)


def shift_round_even(value, shift):
    """Shift right by 0 or 1 bit, rounding halves to even.

    Follows "Arithmetic" in the Transform section of the Novara-SPS
    specification. Works on NumPy arrays.
    """
    if shift == 0:
        return value
    quotient = value >> 1
    odd_half = (value & 1) & (quotient & 1)
    return quotient + odd_half


def saturate(value):
    """Clip to the 16-bit row word and return (clipped, saturated sample count)."""
    clipped = np.clip(value, ROW_MIN, ROW_MAX)
    return clipped, int(np.count_nonzero(clipped != value))


class Transform:
    """The transform of one beam and one level, one work item at a time.

    Follows "Recursion", "Weight plane", "History before prime start" and
    "Arithmetic" in the Transform section of the Novara-SPS specification. Every stage keeps the tail of
    its rows that the next stage reads at a lag, and the counts of as many
    past items as the weight plane's lags reach. Stages 1 to 6 are exact.
    Each later stage adds, shifts by its own bit with round-half-even and
    saturates to 16 bits. A single channel has one row, which every row of
    the first stage reads. Saturations are counted only on the rows that the
    level needs, because levels 1 and 2 never compute rows below their low
    row.
    """

    def __init__(self, plan, level, far_shift=0):
        self.plan = plan
        self.level = level
        self.samples = item_samples(level)
        self.stages = plan.stages
        self.saturations = 0
        self.shift = [0] * (self.stages + 1)
        for stage in range(NEAR_STAGES + 1, self.stages + 1):
            self.shift[stage] = (far_shift >> (8 * level + stage - NEAR_STAGES - 1)) & 1

        # Build the gather tables of every stage
        self.tables = [None]
        for stage in range(1, self.stages + 1):
            high, low = plan.split(stage)
            valid = low >= 0
            subbands = high.shape[0]
            high_channel = np.repeat(2 * np.arange(subbands)[:, None], high.shape[1], axis=1)
            low_channel = high_channel + 1
            read_high = np.where(valid, high, 0)
            read_low = np.where(valid, low, 0)
            if stage == 1:
                read_high = np.zeros_like(read_high)
                read_low_row = np.zeros_like(read_low)
            else:
                read_low_row = read_low
            rows = np.arange(high.shape[1])[None, :]
            needed = valid & (rows >= plan.low_row[level][stage][:, None])
            self.tables.append({
                "valid": valid,
                "needed": needed,
                "high_subband": high_channel,
                "low_subband": low_channel,
                "high_row": read_high,
                "low_row": read_low_row,
                "lag": read_low,
                "near_item": item_lags(read_low, self.samples)[0],
                "far_item": item_lags(read_low, self.samples)[1],
            })
        self.reset()

    def reset(self):
        """Forget every stored sample and count, as at a prime start.

        Follows "History before prime start" in the Transform section: a read
        of an item before the prime start returns value 0 and count 0.
        """
        self.history = []
        self.count_history = []
        for stage in range(self.stages):
            table = self.tables[stage + 1]
            rows = 1 if stage == 0 else self.tables[stage]["valid"].shape[1]
            subbands = self.plan.channels >> stage
            depth = int(table["lag"].max())
            item_depth = int(table["far_item"].max())
            self.history.append(np.zeros((subbands, rows, depth), dtype=np.int64))
            self.count_history.append(np.zeros((subbands, rows, item_depth), dtype=np.int64))

    def step(self, values, counts):
        """Transform one work item.

        values is [channels, samples] of level samples (zero where flagged),
        counts is [channels], the valid input samples of each channel in the
        item. Returns (rows [delay, samples], counts [delay]) of the final
        stage. Saturated far-stage samples add to self.saturations.
        """
        values = np.asarray(values, dtype=np.int64)
        counts = np.asarray(counts, dtype=np.int64)
        current = values[:, None, :]
        current_counts = counts[:, None]
        for stage in range(1, self.stages + 1):
            current, current_counts = self._stage(stage, current, current_counts)
        return current[0], current_counts[0]

    def _stage(self, stage, current, current_counts):
        """Merge subband pairs of one stage for the current item."""
        table = self.tables[stage]
        history = self.history[stage - 1]
        count_history = self.count_history[stage - 1]
        depth = history.shape[2]
        samples = self.samples

        # Gather low half at t and high half at t - dt_low
        full = np.concatenate([history, current], axis=2)
        times = depth + np.arange(samples)[None, None, :]
        low_part = full[table["low_subband"][:, :, None], table["low_row"][:, :, None], times]
        high_part = full[table["high_subband"][:, :, None], table["high_row"][:, :, None],
                         times - table["lag"][:, :, None]]
        merged = low_part + high_part

        # Add counts, high half the larger of the two items its window touches
        full_counts = np.concatenate([current_counts[:, :, None], count_history], axis=2)
        low_count = current_counts[table["low_subband"], table["low_row"]]
        high_subband, high_row = table["high_subband"], table["high_row"]
        high_count = np.maximum(full_counts[high_subband, high_row, table["near_item"]],
                                full_counts[high_subband, high_row, table["far_item"]])
        merged_counts = low_count + high_count

        # Shift and saturate far stages
        if stage > NEAR_STAGES:
            shifted = shift_round_even(merged, self.shift[stage])
            merged, _ = saturate(np.where(table["valid"][:, :, None], shifted, 0))
            _, saturated = saturate(np.where(table["needed"][:, :, None], shifted, 0))
            self.saturations += saturated

        # Keep the tails the next item reads
        if depth:
            self.history[stage - 1] = full[:, :, -depth:]
        if count_history.shape[2]:
            self.count_history[stage - 1] = full_counts[:, :, :count_history.shape[2]]

        valid = table["valid"]
        return np.where(valid[:, :, None], merged, 0), np.where(valid, merged_counts, 0)


class PoisonedReadTransform(Transform):
    """The transform with one lost stage-buffer word, as "Far engine word errors" in the Errors,
    beam states and configuration section describes it.

    buffer_poison names one row (stage, subband, row) of the stage before `stage` whose word
    reads as uncorrectable in that stage's merge of the next item. The merge then sees value 0 and
    count 0 for that row, while stored history keeps the true row, because history is written from
    the near engine's stream or the merge's output and not from the stage buffer.
    """

    buffer_poison = None

    def _stage(self, stage, current, current_counts):
        poison = self.buffer_poison
        if poison is None or poison[0] != stage:
            return super()._stage(stage, current, current_counts)
        self.buffer_poison = None
        _, subband, row = poison
        history = self.history[stage - 1][subband, row].copy()
        count_history = self.count_history[stage - 1][subband, row].copy()
        true_values = current[subband, row].copy()
        true_count = current_counts[subband, row]

        # Merge with the lost row read as zero
        current = current.copy()
        current_counts = current_counts.copy()
        current[subband, row] = 0
        current_counts[subband, row] = 0
        merged, counts = super()._stage(stage, current, current_counts)

        # Put the true row back into stored history
        depth = self.history[stage - 1].shape[2]
        if depth:
            self.history[stage - 1][subband, row] = np.concatenate([history, true_values])[-depth:]
        items = self.count_history[stage - 1].shape[2]
        if items:
            self.count_history[stage - 1][subband, row] = \
                np.concatenate([[true_count], count_history])[:items]
        return merged, counts

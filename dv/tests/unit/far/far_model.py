"""Expected far-engine streams from the reference transform"""

import numpy as np

from nspmodel.fdmt import PoisonedReadTransform, item_samples
from nspmodel.plan import compute_plan, round_ratio

NEAR_STAGES = 6


class CapturingTransform(PoisonedReadTransform):
    """The reference transform with an optional lost stage-buffer word (buffer_poison), keeping
    the stage-6 rows that the near engine hands on."""

    def _stage(self, stage, current, current_counts):
        merged, counts = super()._stage(stage, current, current_counts)
        if stage == NEAR_STAGES:
            self.near_rows = (merged.copy(), counts.copy())
        return merged, counts


GRAIN_MASK = 0xFFFF_FFFF


class FarScenario:
    """Items in work order with their near-engine input rows and expected output rows.

    Grains count from first_grain and wrap at 2^32. prime maps a beam to the grain, counted from
    first_grain, of its later prime start. The other keys below count grains from 0.

    loud maps (beam, level, grain) to one level-sample value that every channel of that item
    takes, which drives the far sums to saturation.

    Poison of a stored far beat is not in the reference model, so it is applied here from the
    specification: after the item that wrote the beat, the beat's rows read as value 0 and count 0
    in the history that later items see.

    plan replaces the fitted plan of the band 1,500 to 1,200 MHz.

    pair_poison maps an odd level-2 item (beam, 2, grain) to one stored row (stage, subband, row)
    whose pair buffer word reads as uncorrectable in that item. The previous item of the row then
    reads as value 0 and count 0 in that item and in every later one, because the item writes its
    pair beat with the word it read.
    """

    def __init__(self, channels, delay, beams, grains, levels=(0, 1, 2), far_shift=0, seed=1,
                 prime=None, poison=None, loud=None, buffer_poison=None, pair_poison=None,
                 plan=None, first_grain=0):
        self.plan = plan if plan is not None else compute_plan(channels, delay, 1500.0, 1200.0)
        self.channels = channels
        self.delay = delay
        self.rng = np.random.default_rng(seed)
        self.items = []
        self.saturated = [0] * beams
        prime = prime or {}
        poison = poison or {}
        loud = loud or {}
        buffer_poison = buffer_poison or {}
        pair_poison = pair_poison or {}
        models = {(beam, level): CapturingTransform(self.plan, level, far_shift)
                  for beam in range(beams) for level in levels}
        prime_start = {beam: first_grain for beam in range(beams)}
        for grain in range(grains):
            for beam in range(beams):
                if prime.get(beam) == grain:
                    prime_start[beam] = (first_grain + grain) & GRAIN_MASK
                    for level in levels:
                        models[(beam, level)].reset()
                for level in levels:
                    model = models[(beam, level)]
                    samples = item_samples(level)
                    limit = 1 << (7 + level)
                    if (beam, level, grain) in loud:
                        values = np.full((channels, samples), loud[(beam, level, grain)],
                                         dtype=np.int64)
                    else:
                        values = self.rng.integers(-limit, limit, size=(channels, samples))
                    counts = self.rng.integers(0, 9, size=channels)
                    before = model.saturations
                    model.buffer_poison = buffer_poison.get((beam, level, grain))
                    if (beam, level, grain) in pair_poison:
                        self._poison_previous(model, level, *pair_poison[(beam, level, grain)])
                    rows, row_counts = model.step(values, counts)
                    self.saturated[beam] += model.saturations - before
                    near_values, near_counts = model.near_rows
                    key = (beam, level, grain)
                    if key in poison:
                        self._poison(model, level, *poison[key])
                    self.items.append({
                        "beam": beam, "level": level, "grain": (first_grain + grain) & GRAIN_MASK,
                        "prime_start": prime_start[beam],
                        "near": self._near_beats(level, near_values, near_counts),
                        "far": self._far_beats(level, rows, row_counts),
                    })

    def reads_of_high_row(self, level, subband, row):
        """Rows of the first far merge of a subband that read one high-half row."""
        stage = NEAR_STAGES + 1
        low = self.low_row(level, stage, subband)
        rows = np.arange(low, int(self.plan.max_row[stage][subband]) + 1)
        ratio = int(self.plan.ratio[stage][subband])
        return int(np.count_nonzero(round_ratio(rows, ratio) == row))

    def low_row(self, level, stage, subband):
        if level == 0:
            return 0
        return int(self.plan.low_row[level][stage][subband])

    def _near_beats(self, level, values, counts):
        beats = []
        samples = item_samples(level)
        blocks = self.channels // 64
        for block in range(blocks):
            low = self.low_row(level, NEAR_STAGES, block)
            high = int(self.plan.max_row[NEAR_STAGES][block]) if self.plan.stages > NEAR_STAGES \
                else self.delay - 1
            for row in range(low, high + 1):
                beats.append({"subband": block, "row": row,
                              "sample": [int(v) & 0xFFFF for v in values[block, row, :samples]]
                              + [0] * (8 - samples),
                              "count": int(counts[block, row]),
                              "last": int(block == blocks - 1 and row == high)})
        return beats

    def _far_beats(self, level, values, counts):
        samples = item_samples(level)
        low = self.low_row(level, self.plan.stages, 0)
        return [{"row": row,
                 "sample": [int(v) & 0xFFFF for v in values[row, :samples]] + [0] * (8 - samples),
                 "count": int(counts[row]), "last": int(row == self.delay - 1)}
                for row in range(low, self.delay)]

    def _poison_previous(self, model, level, stage, subband, row):
        samples = item_samples(level)
        history = model.history[stage - 1]
        if history.shape[2]:
            history[2 * subband, row, -samples:] = 0
        counts = model.count_history[stage - 1]
        if counts.shape[2]:
            counts[2 * subband, row, 0] = 0

    def _poison(self, model, level, stage, subband, group):
        rows_per_beat = (3, 5, 4)[level]
        samples = item_samples(level) * (1, 1, 2)[level]
        high_low = self.low_row(level, stage - 1, 2 * subband)
        rows = range(high_low + group * rows_per_beat, high_low + (group + 1) * rows_per_beat)
        history = model.history[stage - 1]
        for row in rows:
            if row < history.shape[1]:
                history[2 * subband, row, -samples:] = 0
                if level == 0:
                    model.count_history[stage - 1][2 * subband, row, 0] = 0

"""Decimation ladder and work order"""

from dataclasses import dataclass

import numpy as np

from .config import GRAIN_SAMPLES, NUM_LEVELS


@dataclass
class LadderItem:
    """One work item of one level for the near engine.

    values and weights are [channels, 8 >> level]. A weight counts the valid
    input samples behind the level sample.
    """

    beam: int
    level: int
    grain: int
    values: np.ndarray
    weights: np.ndarray

    @property
    def counts(self):
        """Stage-0 weight plane, the valid input samples of each channel."""
        return self.weights.sum(axis=1)


def decimate(values, weights):
    """Form the next level by exact pair sums along time.

    Follows "Ladder" in the Cleaning section of the Novara-SPS specification: sample k of the
    next level is the sum of samples 2k and 2k + 1, and so is its weight.
    """
    values = np.asarray(values, dtype=np.int64)
    weights = np.asarray(weights, dtype=np.int64)
    return values[:, 0::2] + values[:, 1::2], weights[:, 0::2] + weights[:, 1::2]


def ladder_levels(values, weights):
    """Return [(values, weights)] of levels 0, 1 and 2 for one grain of one beam.

    values and weights are [channels, 8] cleaned samples and 0/1 weights.
    """
    levels = [(np.asarray(values, dtype=np.int64), np.asarray(weights, dtype=np.int64))]
    for _ in range(1, NUM_LEVELS):
        levels.append(decimate(*levels[-1]))
    return levels


def work_order(beams, span, span_index):
    """Return the (level, beam, grain) work items of one packet span in order.

    Follows "Work order" in the Design section of the Novara-SPS
    specification: beam by beam in beam order, within a beam the span's
    grains in time order, and within a grain level 0, then level 1, then
    level 2. A grain period carries one item per beam and level, so with span
    8 this is the order of one grain period.
    """
    grains = span // GRAIN_SAMPLES
    first = span_index * grains
    return [(level, beam, first + offset)
            for beam in beams
            for offset in range(grains)
            for level in range(NUM_LEVELS)]

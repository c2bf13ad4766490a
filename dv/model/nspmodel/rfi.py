"""Sample cleaning"""

from collections import Counter

import numpy as np

from .config import GRAIN_SAMPLES

RECIPROCALS = np.array([0] + [(2 ** 24 + n // 2) // n for n in range(1, 9)], dtype=np.int64)
SIGMA_FACTOR = 20534
SIGMA_LIMIT = (1 << 24) - 1
CLEAN_MIN = -128
CLEAN_MAX = 127


def bit_length(values):
    """floor(log2 x) + 1 of every positive element, 0 for 0."""
    values = np.asarray(values, dtype=np.int64)
    length = np.zeros_like(values)
    for bit in range(63):
        length += (values >> bit) > 0
    return length


def reciprocal(values):
    """The shared reciprocal unit: return (m, e) with 1/S = m 2^-15 2^-e.

    Follows "Normalization" in the Cleaning section of the Novara-SPS
    specification, step by step. Works on arrays of S >= 1.
    """
    values = np.asarray(values, dtype=np.int64)
    exponent = bit_length(values) - 1

    # Normalize to Q1.15, dropping lower bits
    shift_down = np.maximum(exponent - 15, 0)
    shift_up = np.maximum(15 - exponent, 0)
    fraction = (values >> shift_down) << shift_up

    # Seed from the 8 bits below the leading one
    index = (fraction >> 7) & 0xFF
    seed = ((2 ** 25) // (513 + 2 * index) + 1) >> 1

    # Refine with one Newton step
    correction = ((2 ** 31 + 2 ** 14 - fraction * seed) >> 15) & 0xFFFF
    refined = seed * correction
    mantissa = ((refined >> 14) + 1) >> 1
    return mantissa, exponent


def round_half_even_quotient(numerator, denominator):
    """Exact numerator / denominator rounded half to even, for positive denominators."""
    numerator = np.asarray(numerator, dtype=np.int64)
    denominator = np.asarray(denominator, dtype=np.int64)
    quotient = numerator // denominator
    remainder = numerator - quotient * denominator
    twice = 2 * remainder
    up = (twice > denominator) | ((twice == denominator) & (quotient % 2 == 1))
    return quotient + up


def grain_estimates(power, used, reference=None):
    """Return (G, D, n) over the used samples of each channel.

    G is the Q16.8 mean and D the Q16.8 mean absolute deviation, taken from
    reference when given (the old mean in an update) and from G otherwise (a
    seed). Follows "Seeding" and "State update" in the Cleaning section of
    the Novara-SPS specification.
    """
    count = used.sum(axis=1)
    reciprocal_count = RECIPROCALS[count]
    total = np.where(used, power, 0).sum(axis=1)
    mean = (total * reciprocal_count + (1 << 15)) >> 16
    centre = mean if reference is None else reference
    deviation = np.where(used, np.abs(256 * power - centre[:, None]), 0).sum(axis=1)
    spread = (deviation * reciprocal_count + (1 << 23)) >> 24
    return mean, spread, count


class Cleaner:
    """nsp_rfi for one beam, one grain at a time.

    Follows the Cleaning section of the Novara-SPS specification. The state
    arrays are M and A (unsigned Q16.8), the hold counter H and the seeded
    flag, one per channel.
    """

    def __init__(self, config, channels=None):
        self.config = config
        self.channels = channels or config.channels
        self.counters = Counter()
        self.clear()

    def clear(self):
        """Start every channel from a cleared state word, as at a prime start."""
        self.elapsed = 0
        self.mean = np.zeros(self.channels, dtype=np.int64)
        self.spread = np.zeros(self.channels, dtype=np.int64)
        self.hold = np.zeros(self.channels, dtype=np.int64)
        self.seeded = np.zeros(self.channels, dtype=bool)

    def grain(self, power, present, host_mask=None):
        """Clean one grain: power and present are [channels, 8].

        Returns (values, weights), both [channels, 8], before zero-DM
        subtraction.
        """
        config = self.config
        power = np.asarray(power, dtype=np.int64)
        present = np.asarray(present, dtype=bool)
        if host_mask is None:
            host_mask = np.zeros(self.channels, dtype=bool)
        host_mask = np.asarray(host_mask, dtype=bool)

        # Seed channels that are not seeded yet
        seeding = ~self.seeded
        seed_mean, seed_spread, seed_count = grain_estimates(power, present)
        newly = seeding & (seed_count > 0)
        self.mean = np.where(newly, seed_mean, self.mean)
        self.spread = np.where(newly, seed_spread, self.spread)
        self.seeded = self.seeded | newly

        # Scale every sample by the reciprocal of sigma
        sigma = np.clip((self.spread * SIGMA_FACTOR + (1 << 13)) >> 14, 1, SIGMA_LIMIT)
        mantissa, exponent = reciprocal(sigma)
        difference = 256 * power - self.mean[:, None]
        scaled = (difference * mantissa[:, None] + (1 << (10 + exponent))[:, None]) \
            >> (11 + exponent)[:, None]

        # Choose each sample's outcome
        masked_channel = host_mask | (self.hold > 0)
        excised = present & (np.abs(scaled) > config.clip_threshold)
        masked = present & ~excised & masked_channel[:, None]
        passed = present & ~excised & ~masked
        used = masked | passed
        values = np.where(passed, np.clip(scaled, CLEAN_MIN, CLEAN_MAX), 0)
        weights = passed.astype(np.int64)
        self.counters["CountExcised"] += int((excised & ~masked_channel[:, None]).sum())
        self.counters["CountMasked"] += int((excised & masked_channel[:, None]).sum())
        self.counters["CountMasked"] += int(masked.sum())

        # Update channels that this grain did not seed
        updating = ~newly & self.seeded
        mean_update, spread_update, used_count = grain_estimates(power, used, self.mean)
        change = updating & (used_count > 0)
        mean_shift = ramped_shift(config.mean_shift, self.elapsed, config.rfi_settle)
        spread_shift = ramped_shift(config.spread_shift, self.elapsed, config.rfi_settle)
        self.elapsed += 1
        new_mean = self.mean + _shift_round(mean_update - self.mean, mean_shift)
        new_spread = self.spread + _shift_round(spread_update - self.spread, spread_shift)
        self.mean = np.where(change, new_mean, self.mean)
        self.spread = np.where(change, new_spread, self.spread)

        # Trip or count down the automatic mask
        excisions = excised.sum(axis=1)
        integer_spread = self.spread >> 8
        trip = (excisions > config.excision_limit) | (
            self.seeded & ((integer_spread < config.spread_low)
                           | (integer_spread > config.spread_high)))
        self.hold = np.where(trip, config.mask_hold, np.maximum(self.hold - 1, 0))
        return values, weights


SETTLE_MAX = 12


def settle_span(code):
    """Grains or items of a settle span from its register code: none for 0, else 2^code, a code
    above 12 acting as 12."""
    return 0 if code == 0 else 1 << min(code, SETTLE_MAX)


def ramped_shift(shift, elapsed, code):
    """Shift of an average in its settle span, floor(log2(elapsed + 1)) up to the register's."""
    shift = min(shift, 15)
    if elapsed < settle_span(code):
        return min(shift, (elapsed + 1).bit_length() - 1)
    return shift


def _shift_round(value, shift):
    """(value + 2^(shift-1)) >>> shift, or value itself for a shift of 0."""
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def zero_dm(values, weights):
    """Subtract the per-sample mean over valid channels from one beam's samples.

    Follows "Zero-DM subtraction" in the Cleaning section of the Novara-SPS
    specification. values and weights are [channels, samples].
    """
    values = np.asarray(values, dtype=np.int64)
    valid = np.asarray(weights) == 1
    count = valid.sum(axis=0)
    total = np.where(valid, values, 0).sum(axis=0)
    mean = round_half_even_quotient(total, np.maximum(count, 1))
    adjusted = np.clip(values - mean[None, :], CLEAN_MIN, CLEAN_MAX)
    return np.where(valid, adjusted, 0)


def clean_span(cleaner, power, present, host_mask=None, restart=False):
    """Clean one beam's packet span of [channels, span] samples, grain by grain.

    restart clears the state first, as when the span's first grain is the
    beam's prime start. Returns (values, weights) after zero-DM subtraction.
    """
    if restart:
        cleaner.clear()
    grains = power.shape[1] // GRAIN_SAMPLES
    values, weights = [], []
    for grain in range(grains):
        window = slice(grain * GRAIN_SAMPLES, (grain + 1) * GRAIN_SAMPLES)
        grain_values, grain_weights = cleaner.grain(power[:, window], present[:, window],
                                                    host_mask)
        values.append(grain_values)
        weights.append(grain_weights)
    values = np.concatenate(values, axis=1)
    weights = np.concatenate(weights, axis=1)
    return zero_dm(values, weights), weights

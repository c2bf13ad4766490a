"""Boxcar search"""

from collections import Counter
from dataclasses import dataclass

import numpy as np

from .config import GRAIN_SAMPLES, WIDTHS
from .rfi import reciprocal, settle_span

NARROW_WIDTHS = 6
SNR_FRACTION_BITS = 6
SNR_MAX_CODE = 65535
HISTORY_SAMPLES = 256
VARIANCE_MAX = (1 << 32) - 1
NOISE_CLIP = 5


def snr_value(box_sum, width, mean, variance, count):
    """S/N of one window in floating point from the integer codes.

    Follows "S/N" in the Search section of the Novara-SPS specification:
    mean is signed Q16.8, variance unsigned Q16.16 and count unsigned Q.8.
    Returns None when v n_w is 0.
    """
    scale = (variance / 65536.0) * (count / 256.0)
    if scale <= 0:
        return None
    return (box_sum - width * mean / 256.0) / np.sqrt(scale) / np.sqrt(width)


def snr_code(value):
    """Report an S/N in Q10.6: rounded to nearest, negatives 0, saturated at 65,535."""
    code = int(np.floor(value * (1 << SNR_FRACTION_BITS) + 0.5))
    return min(max(code, 0), SNR_MAX_CODE)


def snr_matches(code, value):
    """True when a reported Q10.6 code meets the RTL contract for a formula value.

    Follows "S/N" in the Search section: within 0.2% plus one LSB of the
    floating-point value, after the clamp to the reportable range.
    """
    limit = SNR_MAX_CODE / (1 << SNR_FRACTION_BITS)
    target = min(max(value, 0.0), limit)
    return abs(code / (1 << SNR_FRACTION_BITS) - target) <= 0.002 * target + 1.0 / (
        1 << SNR_FRACTION_BITS)


def near_threshold(value, threshold_code):
    """True when a window's S/N lies inside the contract band around a threshold,
    so the RTL may report the hit or not."""
    low = snr_code(value * 0.998 - 1.0 / (1 << SNR_FRACTION_BITS))
    high = snr_code(value * 1.002 + 1.0 / (1 << SNR_FRACTION_BITS))
    return low < threshold_code <= high


def near_threshold_codes(value, threshold_code):
    """near_threshold over an array of window values."""
    lsb = 1.0 / (1 << SNR_FRACTION_BITS)
    low = np.clip(np.floor((value * 0.998 - lsb) * (1 << SNR_FRACTION_BITS) + 0.5), 0,
                  SNR_MAX_CODE)
    high = np.clip(np.floor((value * 1.002 + lsb) * (1 << SNR_FRACTION_BITS) + 0.5), 0,
                   SNR_MAX_CODE)
    return (low < threshold_code) & (threshold_code <= high)


def shift_round(value, shift):
    """(value + 2^(shift-1)) >>> shift, or value itself for a shift of 0."""
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


@dataclass
class Hit:
    """hit_beat_t payload: one row and level sample's best width."""

    row: int
    sample: int
    width: int
    snr: int
    value: float


class Boxcar:
    """nsp_boxcar for one beam and level, one item at a time.

    Follows "Boxcar", "Window counts", "Noise estimate", "Settling", "S/N",
    "Eligibility" and "Hits" in the Search section of the Novara-SPS
    specification. Rows are the level's searched rows, first_row to D - 1.
    Memory errors and the lost-prefix restart are not modelled, so every
    read is good. With inclusive set, a window whose S/N lies inside the
    contract band around CAND_THRESHOLD is taken as reaching it, which is
    the other outcome that the contract allows the RTL.
    """

    def __init__(self, config, level, first_row, rows, inclusive=False):
        self.config = config
        self.inclusive = inclusive
        self.level = level
        self.samples = GRAIN_SAMPLES >> level
        self.first_row = first_row
        self.rows = rows
        self.counters = Counter()
        self.prime(0, seed=True)

    def prime(self, grain, seed=True):
        """Empty the history at a prime start and seed the noise estimate in PRIME."""
        config = self.config
        self.prime_start = grain
        self.settling = seed
        self.history = np.zeros((self.rows, HISTORY_SAMPLES), dtype=np.int64)
        self.count_history = np.zeros((self.rows, HISTORY_SAMPLES // self.samples + 1),
                                      dtype=np.int64)
        if seed:
            seed_mean = config.noise_mean_seed & 0xFFFF
            seed_mean -= (seed_mean & 0x8000) << 1
            self.mean = np.full(self.rows, seed_mean, dtype=np.int64)
            self.variance = np.full(self.rows, config.noise_var_seed, dtype=np.int64)

    def window_counts(self, width):
        """Aligned counts n_w(g) and n_w(g - 1) in Q.8, each [rows]."""
        samples = self.samples
        counts = self.count_history
        if width < samples:
            return (256 * counts[:, -1] // samples, 256 * counts[:, -2] // samples)
        items = width // samples
        current = counts[:, -items:].sum(axis=1)
        previous = counts[:, -items - 1:-1].sum(axis=1)
        return 256 * current // width, 256 * previous // width

    def step(self, grain, values, counts):
        """Search one item: values [rows, samples] and counts [rows].

        Returns the item's hits in row order, then sample order.
        """
        config = self.config
        samples = self.samples
        level = self.level
        values = np.asarray(values, dtype=np.int64)
        counts = np.asarray(counts, dtype=np.int64)
        self.history = np.concatenate([self.history[:, -HISTORY_SAMPLES:], values], axis=1)
        self.count_history = np.concatenate([self.count_history[:, 1:], counts[:, None]], axis=1)
        prefix = np.concatenate([np.zeros((self.rows, 1), dtype=np.int64),
                                 np.cumsum(self.history, axis=1)], axis=1)

        # Test every width's count once per item
        counted = {}
        for index, width in enumerate(WIDTHS):
            current, previous = self.window_counts(width)
            passed = current >= 256 * config.min_count
            self.counters["CountMinCountMiss"] += int((~passed).sum())
            counted[index] = (current, previous, passed)

        # Place the lagged item in the settle spans
        lag = HISTORY_SAMPLES // samples
        into_span = grain - self.prime_start - lag - settle_span(config.rfi_settle)
        span = settle_span(config.noise_settle)
        shift = min(config.noise_shift, 15)
        hold = False
        settled = True
        rfi_samples = 0
        if self.settling:
            rfi_samples = GRAIN_SAMPLES * settle_span(config.rfi_settle)
            hold = into_span < 0
            settled = span == 0 or into_span >= span
            if 0 <= into_span < span:
                shift = min(shift, (into_span + 1).bit_length() - 1)

        # Evaluate every width at every sample it is defined for
        hits = []
        sweep = (np.arange(self.rows) + self.first_row) << level
        mean = self.mean / 256.0
        variance = self.variance / 65536.0
        for k in range(samples):
            end = HISTORY_SAMPLES + k + 1
            last_input = GRAIN_SAMPLES * grain + ((k + 1) << level) - 1
            covered = last_input - GRAIN_SAMPLES * self.prime_start + 1
            best_code = np.full(self.rows, -1, dtype=np.int64)
            best_width = np.zeros(self.rows, dtype=np.int64)
            best_value = np.zeros(self.rows)
            for index, width in enumerate(WIDTHS):
                if index >= NARROW_WIDTHS and k != samples - 1:
                    continue
                current, previous, passed = counted[index]
                count = current if k == samples - 1 else np.maximum(current, previous)
                box = prefix[:, end] - prefix[:, end - width]
                scale = variance * (count / 256.0)
                searched = passed & (covered >= sweep + (width << level) + rfi_samples) \
                    & (scale > 0) & settled
                value = (box - width * mean) / np.sqrt(np.where(scale > 0, scale, 1.0)) \
                    / np.sqrt(width)
                code = np.clip(np.floor(value * (1 << SNR_FRACTION_BITS) + 0.5), 0, SNR_MAX_CODE)
                reached = code >= config.cand_threshold
                if self.inclusive:
                    reached |= near_threshold_codes(value, config.cand_threshold)
                better = searched & reached & (code > best_code)
                best_code = np.where(better, code, best_code)
                best_width = np.where(better, index, best_width)
                best_value = np.where(better, value, best_value)
            for row in np.nonzero(best_code >= 0)[0]:
                hits.append(Hit(int(row) + self.first_row, k, int(best_width[row]),
                                int(best_code[row]), float(best_value[row])))
        hits.sort(key=lambda hit: (hit.row, hit.sample))

        # Update from the item just beyond the widest window, which no window of this item reads
        if not hold:
            self._update_noise(self.history[:, :samples], self.count_history[:, 0], shift)
        return hits

    def _update_noise(self, values, counts, shift):
        """Update mu and v from the sum of the lagged item, nu clipped at 5 v. Follows "Noise
        estimate"."""
        total = values.sum(axis=1)
        error = 256 * total - self.samples * self.mean
        mantissa, exponent = reciprocal(np.maximum(counts, 1))
        squared = error * error
        nu = np.empty_like(squared)
        for row in range(self.rows):
            scaled = (int(squared[row]) * int(mantissa[row]) + (1 << (14 + int(exponent[row])))) \
                >> (15 + int(exponent[row]))
            nu[row] = min(scaled, VARIANCE_MAX, NOISE_CLIP * int(self.variance[row]))
        new_mean = self.mean + shift_round((total << (5 + self.level)) - self.mean, shift)
        new_variance = self.variance + shift_round(nu - self.variance, shift)
        update = counts > 0
        self.mean = np.where(update, new_mean, self.mean)
        self.variance = np.where(update, new_variance, self.variance)

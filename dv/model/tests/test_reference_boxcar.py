"""Boxcar self-checks"""

import math

import numpy as np
import pytest

from nspmodel.boxcar import Boxcar, near_threshold, snr_code, snr_matches, snr_value
from nspmodel.config import Config
from nspmodel.rfi import reciprocal

WIDTHS = [1, 2, 4, 8, 16, 32, 64, 128, 256]


def boxcar_config(**changes):
    settings = dict(beams=1, channels=64, delay=64, cand_threshold=3 * 64, min_count=4,
                    noise_var_seed=64 << 16, noise_mean_seed=0, noise_shift=3)
    settings.update(changes)
    return Config(**settings)


def brute_force(config, level, first_row, values, counts, prime_start=0):
    """Search a whole record window by window with scalar arithmetic.

    values is [rows, time] at the level and counts is [rows, items].
    Returns {(item, row, sample): (width index, code)} and the count misses.
    """
    samples = 8 >> level
    rows, items = counts.shape
    seed = config.noise_mean_seed - ((config.noise_mean_seed & 0x8000) << 1)
    mean = [seed] * rows
    variance = [config.noise_var_seed] * rows
    found = {}
    misses = 0
    shift = config.noise_shift
    for item in range(items):
        for row in range(rows):
            def aligned(width, at):
                if at < 0:
                    return 0
                if width < samples:
                    return 256 * int(counts[row, at]) // samples
                first = at - width // samples + 1
                return 256 * int(counts[row, max(first, 0):at + 1].sum()) // width
            for index, width in enumerate(WIDTHS):
                misses += aligned(width, item) < 256 * config.min_count
            for k in range(samples):
                time = item * samples + k
                best = None
                for index, width in enumerate(WIDTHS):
                    if index >= 6 and k != samples - 1:
                        continue
                    if aligned(width, item) < 256 * config.min_count:
                        continue
                    count = aligned(width, item)
                    if k != samples - 1:
                        count = max(count, aligned(width, item - 1))
                    sweep = (row + first_row) << level
                    covered = 8 * item + ((k + 1) << level) - 1 - 8 * prime_start + 1
                    if covered < sweep + (width << level):
                        continue
                    box = int(values[row, max(0, time - width + 1):time + 1].sum())
                    value = snr_value(box, width, mean[row], variance[row], count)
                    if value is None:
                        continue
                    code = snr_code(value)
                    if code >= config.cand_threshold and (best is None or code > best[1]):
                        best = (index, code)
                if best is not None:
                    found[(item, row + first_row, k)] = best

            # Update the estimate from the item just beyond the widest window
            lagged = item - 256 // samples
            count = int(counts[row, lagged]) if lagged >= 0 else 0
            if count > 0:
                total = int(values[row, lagged * samples:(lagged + 1) * samples].sum())
                error = 256 * total - samples * mean[row]
                mantissa, exponent = (int(part[0]) for part in reciprocal([count]))
                nu = min((error * error * mantissa + (1 << (14 + exponent))) >> (15 + exponent),
                         (1 << 32) - 1, 5 * variance[row])
                step = (1 << (shift - 1)) if shift else 0
                mean[row] += ((total << (5 + level)) - mean[row] + step) >> shift
                variance[row] += (nu - variance[row] + step) >> shift
    return found, misses


@pytest.mark.parametrize("level", [0, 1, 2])
def test_hits_match_brute_force(level):
    rng = np.random.default_rng(10 + level)
    config = boxcar_config(cand_threshold=2 * 64)
    samples = 8 >> level
    rows, first_row, items = 12, 20, 160 // samples
    weight = 1 << level
    counts = rng.integers(0, 8 * weight, size=(rows, items)) * 8
    counts[:, 30:33] = 0
    values = np.round(rng.normal(0, 8 * math.sqrt(weight * 8), size=(rows, items * samples)))
    values = values.astype(np.int64)
    values[3, 90:110] += 60 * weight

    boxcar = Boxcar(config, level, first_row, rows)
    found = {}
    for item in range(items):
        window = slice(item * samples, (item + 1) * samples)
        for hit in boxcar.step(item, values[:, window], counts[:, item]):
            found[(item, hit.row, hit.sample)] = (hit.width, hit.snr)
    expected, misses = brute_force(config, level, first_row, values, counts)
    print(f"level {level}: {len(found)} hits, {misses} count misses")
    assert found == expected
    assert boxcar.counters["CountMinCountMiss"] == misses
    assert len(found) > 10


def test_inclusive_threshold_adds_only_band_hits():
    rng = np.random.default_rng(30)
    config = boxcar_config(cand_threshold=2 * 64)
    rows, items = 12, 40
    values = np.round(rng.normal(0, 8 * math.sqrt(8), size=(rows, items * 8))).astype(np.int64)
    counts = np.full((rows, items), 64)
    strict = Boxcar(config, 0, 0, rows)
    inclusive = Boxcar(config, 0, 0, rows, inclusive=True)
    added = 0
    for item in range(items):
        window = slice(item * 8, (item + 1) * 8)
        exact = {(hit.row, hit.sample): hit for hit in
                 strict.step(item, values[:, window], counts[:, item])}
        wide = {(hit.row, hit.sample): hit for hit in
                inclusive.step(item, values[:, window], counts[:, item])}
        assert exact.keys() <= wide.keys()
        for key in wide.keys() - exact.keys():
            assert near_threshold(wide[key].value, config.cand_threshold)
            added += 1
    print(f"{added} windows inside the band added as hits")
    assert added


def test_noise_estimate_converges():
    rng = np.random.default_rng(20)
    config = boxcar_config(noise_shift=5, noise_var_seed=1 << 16, noise_mean_seed=0)
    boxcar = Boxcar(config, 0, 0, 16)
    sigma_per_count = 3.0
    for item in range(400):
        counts = np.full(16, 48)
        values = np.round(rng.normal(5.0, sigma_per_count * math.sqrt(6), size=(16, 8)))
        boxcar.step(item, values.astype(np.int64), counts)
    mean = boxcar.mean.mean() / 256
    variance = boxcar.variance.mean() / 65536

    # Gaussian item sums settle where v = E[min(nu, 5 v)], at 0.948 of their variance
    expected = 0.948 * sigma_per_count ** 2
    print(f"mean {mean:.3f} (5), variance per count {variance:.3f} ({expected:.3f})")
    assert abs(mean - 5.0) < 0.3
    assert abs(variance / expected - 1) < 0.1


def test_pulse_snr_from_known_noise():
    rng = np.random.default_rng(21)
    sigma = 10.0
    config = boxcar_config(noise_var_seed=int(sigma ** 2 * 65536), noise_shift=15,
                           cand_threshold=5 * 64, min_count=1)
    boxcar = Boxcar(config, 0, 0, 4)
    values = np.round(rng.normal(0, sigma, size=(4, 400))).astype(np.int64)
    values[:, 200:216] = np.round(rng.normal(0, sigma, size=(4, 16))) + 25
    best = {}
    for item in range(50):
        hits = boxcar.step(item, values[:, item * 8:(item + 1) * 8], np.full(4, 8))
        for hit in hits:
            if hit.row not in best or hit.snr > best[hit.row].snr:
                best[hit.row] = hit
    for row in range(4):
        hit = best[row]
        window = values[row, 200:216].sum()
        expected = window / (sigma * 4)
        assert WIDTHS[hit.width] == 16
        assert abs(hit.value - expected) < 0.02 * expected


def test_snr_reporting():
    assert snr_code(10.0) == 640 and snr_code(-3.0) == 0 and snr_code(2000.0) == 65535
    assert snr_code(1.0 / 128) == 1 and snr_code(1.0 / 128 - 1e-9) == 0
    assert snr_value(100, 4, 0, 0, 256) is None

    # Check the contract band: 0.2% plus one LSB
    assert snr_matches(snr_code(50.0) + 6, 50.0)
    assert not snr_matches(snr_code(50.0) + 8, 50.0)
    assert snr_matches(65535, 5000.0)
    assert near_threshold(10.0, 640) and near_threshold(10.01, 640)
    assert not near_threshold(11.0, 640)

"""Cleaning self-checks"""

from fractions import Fraction

import numpy as np

from nspmodel.config import Config
from nspmodel.rfi import Cleaner, clean_span, reciprocal, zero_dm


def rfi_config(**changes):
    settings = dict(beams=1, channels=64, delay=64, clip_threshold=96, mean_shift=4,
                    spread_shift=4, spread_low=0, spread_high=65535, excision_limit=8,
                    mask_hold=0)
    settings.update(changes)
    return Config(**settings)


def test_reciprocal_accuracy():
    rng = np.random.default_rng(1)
    values = np.concatenate([np.arange(1, 1 << 16), rng.integers(1 << 16, 1 << 24, 200000),
                             [(1 << 24) - 1]])
    mantissa, exponent = reciprocal(values)
    assert np.all((mantissa >= 1 << 14) & (mantissa <= 1 << 15))
    assert np.all(exponent == np.floor(np.log2(values.astype(np.float64))))
    error = np.abs(mantissa * values / 2.0 ** (15 + exponent) - 1)
    print(f"reciprocal: largest relative error {error.max():.2e}")
    assert error.max() <= 3 * 2.0 ** -15


def test_seed_and_scale_follow_their_formulas():
    rng = np.random.default_rng(2)
    config = rfi_config(clip_threshold=1 << 15)
    cleaner = Cleaner(config)
    power = rng.integers(500, 3000, size=(64, 8))
    present = rng.random((64, 8)) < 0.9
    present[0] = False
    values, weights = cleaner.grain(power, present)

    # Check the seed against the exact mean and mean absolute deviation
    for channel in range(1, 64):
        samples = power[channel][present[channel]]
        mean = 256 * Fraction(int(samples.sum()), len(samples))
        assert abs(cleaner.mean[channel] - mean) <= 1
        deviation = sum(abs(256 * int(x) - int(cleaner.mean[channel])) for x in samples)
        assert abs(cleaner.spread[channel] - Fraction(deviation, len(samples))) <= 1
    assert not cleaner.seeded[0]

    # Check each scaled sample against 16 (x - mean) / sigma
    sigma = np.maximum(1, np.round(cleaner.spread * 20534 / 2 ** 14)) / 256
    ideal = 16 * (power - cleaner.mean[:, None] / 256) / sigma[:, None]
    expected = np.clip(ideal, -128, 127)
    assert np.all(np.abs(values - expected)[weights == 1] <= 1.01)
    assert np.all(values[weights == 0] == 0)
    assert np.array_equal(weights, present.astype(int))


def test_noise_is_scaled_to_sixteen():
    rng = np.random.default_rng(3)
    config = rfi_config(clip_threshold=120)
    cleaner = Cleaner(config, 256)
    offsets = rng.integers(800, 4000, size=256)
    sigmas = rng.integers(20, 200, size=256)
    collected = []
    for grain in range(120):
        power = np.round(rng.normal(offsets[:, None], sigmas[:, None], size=(256, 8))).astype(int)
        values, weights = cleaner.grain(power, np.ones((256, 8), dtype=bool))
        if grain >= 40:
            collected.append(values[weights == 1])
    samples = np.concatenate(collected)
    print(f"cleaned noise: mean {samples.mean():.3f}, sigma {samples.std():.3f}")
    assert abs(samples.mean()) < 0.5
    assert abs(samples.std() / 16 - 1) < 0.05


def test_every_received_sample_is_counted():
    rng = np.random.default_rng(4)
    config = rfi_config(clip_threshold=60, excision_limit=2, mask_hold=3)
    cleaner = Cleaner(config, 128)
    host_mask = np.zeros(128, dtype=bool)
    host_mask[[5, 77]] = True
    received = 0
    passed = 0
    for grain in range(60):
        power = np.round(rng.normal(1000, 30, size=(128, 8))).astype(int)
        if grain % 7 == 3:
            power[20:40, 2:6] += 2000
        present = rng.random((128, 8)) < 0.95
        values, weights = cleaner.grain(power, present, host_mask)
        received += int(present.sum())
        passed += int(weights.sum())
        assert np.all(weights[host_mask] == 0)
    counted = cleaner.counters["CountExcised"] + cleaner.counters["CountMasked"]
    print(f"received {received}, weight 1 {passed}, counters {dict(cleaner.counters)}")
    assert received == passed + counted
    assert cleaner.counters["CountExcised"] > 0


def test_automatic_mask_holds():
    config = rfi_config(spread_low=1, mask_hold=3, clip_threshold=32767)
    cleaner = Cleaner(config)
    flat = np.full((64, 8), 1000)
    present = np.ones((64, 8), dtype=bool)

    # Check a flat channel trips, stays masked and releases once it is noisy
    rng = np.random.default_rng(5)
    masked_grains = []
    for grain in range(12):
        power = flat.copy()
        if grain >= 2:
            power = np.round(rng.normal(1000, 40, size=(64, 8))).astype(int)
        _, weights = cleaner.grain(power, present)
        masked_grains.append(bool(weights.sum() == 0))
    print(f"masked grains: {masked_grains}")
    assert masked_grains[:5] == [False, True, True, True, True]
    assert not masked_grains[-1]


def test_stale_spread_excises_every_sample():
    config = rfi_config(spread_low=0, mask_hold=3, clip_threshold=96)
    cleaner = Cleaner(config)
    present = np.ones((64, 8), dtype=bool)
    cleaner.grain(np.full((64, 8), 1000), present)

    # Excised samples never update the state, so a collapsed spread stays collapsed
    rng = np.random.default_rng(8)
    for _ in range(20):
        power = np.round(rng.normal(1000, 40, size=(64, 8))).astype(int)
        _, weights = cleaner.grain(power, present)
        assert np.all(weights[power != 1000] == 0)
    assert np.all(cleaner.spread == 0)


def test_zero_dm_is_exact():
    rng = np.random.default_rng(6)
    values = rng.integers(-128, 128, size=(64, 32))
    weights = (rng.random((64, 32)) < 0.8).astype(int)
    values[weights == 0] = 0
    weights[:, 5] = 0
    values[:, 5] = 0
    values[:3, 7] = 3
    weights[:3, 7] = 1
    weights[3:, 7] = 0
    values[3:, 7] = 0
    adjusted = zero_dm(values, weights)
    for sample in range(32):
        valid = weights[:, sample] == 1
        if not valid.any():
            assert np.all(adjusted[:, sample] == 0)
            continue
        mean = Fraction(int(values[valid, sample].sum()), int(valid.sum()))
        floor = mean.numerator // mean.denominator
        rest = mean - floor
        rounded = floor + (1 if rest > Fraction(1, 2) or (rest == Fraction(1, 2) and floor % 2) else 0)
        expected = np.clip(values[valid, sample] - rounded, -128, 127)
        assert np.array_equal(adjusted[valid, sample], expected)
        assert np.all(adjusted[~valid, sample] == 0)
    assert np.all(adjusted[:3, 7] == 0)


def test_restart_clears_state():
    rng = np.random.default_rng(7)
    config = rfi_config()
    first = Cleaner(config)
    second = Cleaner(config)
    power = rng.integers(900, 1100, size=(64, 32))
    present = np.ones((64, 32), dtype=bool)
    clean_span(first, power, present)
    again, _ = clean_span(first, power, present, restart=True)
    fresh, _ = clean_span(second, power, present)
    assert np.array_equal(again, fresh)

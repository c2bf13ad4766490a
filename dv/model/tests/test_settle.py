"""Residual error of the settled noise estimates"""

import numpy as np

from nspmodel.boxcar import Boxcar
from nspmodel.config import GRAIN_SAMPLES, Config
from nspmodel.rfi import SIGMA_FACTOR, Cleaner, settle_span

CHANNELS = 256
NOISE_MEAN = 2000.0
NOISE_SIGMA = 50.0
ROWS = 256
ROW_COUNT = 8 * CHANNELS
CLEAN_VARIANCE = 256.0
WIDEST_ITEMS = 32


def test_rfi_gain_after_settle_span():
    rng = np.random.default_rng(5)
    config = Config(beams=1, channels=CHANNELS, delay=64, mean_shift=8, spread_shift=8,
                    rfi_settle=5, clip_threshold=96, spread_high=65535, excision_limit=8)
    cleaner = Cleaner(config)
    for _ in range(settle_span(config.rfi_settle)):
        power = np.round(NOISE_MEAN + NOISE_SIGMA * rng.normal(size=(CHANNELS, GRAIN_SAMPLES)))
        cleaner.grain(power.astype(np.int64), np.ones((CHANNELS, GRAIN_SAMPLES), dtype=bool))

    # Compare each channel's gain with the one that the true sigma gives
    sigma = cleaner.spread * SIGMA_FACTOR / 2.0 ** 14 / 256.0
    gain = NOISE_SIGMA / sigma
    print(f"RFI_SETTLE {config.rfi_settle}: gain mean {100 * (gain.mean() - 1):+.2f}%, rms "
          f"{100 * gain.std():.1f}%, mean square {100 * ((gain ** 2).mean() - 1):+.2f}%",
          flush=True)
    assert abs(gain.mean() - 1) < 0.005
    assert abs((gain ** 2).mean() - 1) < 0.01


def test_boxcar_variance_after_settle_span():
    rng = np.random.default_rng(6)
    for settle, rms_limit in ((6, 0.25), (10, 0.06)):
        config = Config(beams=1, channels=CHANNELS, delay=64, noise_shift=10,
                        noise_settle=settle, noise_var_seed=int(CLEAN_VARIANCE) << 16,
                        cand_threshold=65535, min_count=1)
        boxcar = Boxcar(config, 0, 0, ROWS)
        for grain in range(WIDEST_ITEMS + settle_span(settle) + 1):
            values = rng.normal(0, np.sqrt(CLEAN_VARIANCE * ROW_COUNT / GRAIN_SAMPLES),
                                size=(ROWS, GRAIN_SAMPLES))
            boxcar.step(grain, np.round(values).astype(np.int64), np.full(ROWS, ROW_COUNT))

        # The clip at 5 v holds v near 0.948 of the true variance
        variance = boxcar.variance / 65536.0 / CLEAN_VARIANCE
        print(f"NOISE_SETTLE {settle}: v mean {100 * (variance.mean() - 1):+.1f}%, rms "
              f"{100 * variance.std():.1f}% from row to row", flush=True)
        assert abs(variance.mean() - 0.948) < 0.03
        assert variance.std() < rms_limit

"""S/N error sources"""

import functools
from dataclasses import dataclass

import numpy as np

from nspmodel.accuracy import accuracy_config
from nspmodel.boxcar import HISTORY_SAMPLES, NOISE_CLIP, VARIANCE_MAX, Boxcar, shift_round
from nspmodel.config import GRAIN_SAMPLES, NUM_LEVELS, WIDTHS
from nspmodel.dedisperse import Pulse, channel_delays, inject, search, subtract_zero_dm
from nspmodel.fdmt import Transform
from nspmodel.plan import channel_edges, compute_plan, round_ratio, unroll_tracks
from nspmodel.rfi import (SIGMA_FACTOR, SIGMA_LIMIT, Cleaner, clean_span, grain_estimates,
                          reciprocal, settle_span, zero_dm)
from nspmodel.tracks import row_counts

BAND = (1450.0, 1150.0)
CHANNELS = 256
DELAY = 64
GRAINS = 105
END_TIME = 768
SEARCH_FROM = END_TIME - 64
NOISE_MEAN = 2000.0
NOISE_SIGMA = 50.0
CLEAN_SIGMA = 16.0
SEED = 23
SNR_SCALE = 64.0
CHECKED = (20, 33)
DETECTED_SNR = 10.0
WIDE_WIDTH_INDEX = 6
PULSE_SNRS = (10.0, 15.0, 25.0, 50.0)
PULSE_WIDTHS = (1, 2, 4, 8, 16, 32, 64, 128, 256)
PULSE_SWEEPS = (20, 45, 90, 120, 150, 200, 240)
SOURCES = ("cleaning", "tracks", "counts", "noise", "rounding")
LABELS = {
    "cleaning": "Normalization and 8-bit samples of nsp_rfi",
    "tracks": "Quantized tracks of the transform",
    "counts": "Grain-resolved counts",
    "noise": "Running noise estimate",
    "rounding": "Reciprocal square roots and Q10.6 code",
}


def population():
    """Every S/N with every width, the sweeps taken in turn so that each level's range is hit."""
    cases = []
    for snr_index, snr in enumerate(PULSE_SNRS):
        for width_index, width in enumerate(PULSE_WIDTHS):
            sweep = PULSE_SWEEPS[(snr_index + width_index * len(PULSE_SNRS)) % len(PULSE_SWEEPS)]
            cases.append(Pulse(sweep=sweep, width=width, end_time=END_TIME, snr=snr))
    return cases


def decimate(values, level):
    """Exact sums of 2^L neighboring samples along the last axis."""
    factor = 1 << level
    return values.reshape(*values.shape[:-1], -1, factor).sum(axis=-1)


def track_sums(data, offsets):
    """Sums of data [channels, time] along tracks of per-channel offsets [rows, channels],
    zero before the record's start."""
    channels, length = data.shape
    pad = int(offsets.max())
    padded = np.concatenate([np.zeros((channels, pad), dtype=data.dtype), data], axis=1)
    windows = np.lib.stride_tricks.sliding_window_view(padded, length, axis=1)
    sums = np.zeros((offsets.shape[0], length), dtype=data.dtype)
    for channel in range(channels):
        sums += windows[channel][pad - offsets[:, channel]]
    return sums


def row_fit_tracks(plan, rows):
    """Tracks [rows, channels] when every row of every subband takes its own split, the share's
    or a sample either side, by the least squares of the plan's fit. The engines read one
    ratio per subband, so this rule is only measured here."""
    channels, delay = plan.channels, plan.delay
    inverse = channel_edges(channels, *BAND) ** -2.0
    share = compute_plan(channels, delay, *BAND, fit=False).ratio
    every = np.arange(delay, dtype=np.int64)
    tracks = np.zeros((channels, delay, 1), dtype=np.int64)
    for stage in range(1, plan.stages + 1):
        size = 1 << stage
        subbands = channels >> stage
        top = np.arange(subbands) * size
        channel = top[:, None] + np.arange(size)[None, :]
        fraction = ((inverse[top + size][:, None] - inverse[channel + 1])
                    / (inverse[top + size] - inverse[top])[:, None])
        ideal = every[None, :, None] * fraction[:, None, :]
        if stage == plan.stages:
            ideal = np.rint(ideal)
        nearest = round_ratio(every[None, :], share[stage][:, None])
        subband = np.arange(subbands)[:, None]
        best, chosen = None, None

        # Keep the share's split unless a sample either side costs less
        for offset in (0, -1, 1):
            high = np.clip(nearest + offset, 0, every[None, :])
            low = every[None, :] - high
            high_row, low_row = (0 * high, 0 * low) if stage == 1 else (high, low)
            merged = np.concatenate([tracks[2 * subband, high_row] + low[:, :, None],
                                     tracks[2 * subband + 1, low_row]], axis=2)
            error = merged - ideal
            cost = (error ** 2).sum(axis=2)
            if stage == plan.stages:
                cost -= error.sum(axis=2) ** 2 / size
            if best is None:
                best, chosen = cost, merged
            else:
                better = cost < best
                best = np.where(better, cost, best)
                chosen = np.where(better[:, :, None], merged, chosen)
        tracks = chosen
    return tracks[0, rows]


def middle_tracks(plan, rows):
    """Tracks [rows, channels] when each subband's time is referenced to its middle edge, and
    each half's row and lag are rounded on their own. Only measured here, because it needs a
    lag on both halves of every merge."""
    inverse = channel_edges(plan.channels, *BAND) ** -2.0

    @functools.lru_cache(maxsize=None)
    def subband_offsets(stage, subband, row):
        size = 1 << stage
        top = subband * size
        middle, bottom = top + size // 2, top + size
        whole = inverse[bottom] - inverse[top]

        def rounded(start, stop):
            return int(np.floor(row * (inverse[stop] - inverse[start]) / whole + 0.5))
        if stage == 1:
            return (0, -rounded(middle, bottom))
        high_row, low_row = rounded(top, middle), rounded(middle, bottom)
        high_lag = rounded(top + size // 4, middle)
        low_lag = rounded(middle, middle + size // 4)
        return (tuple(high_lag + offset
                      for offset in subband_offsets(stage - 1, 2 * subband, high_row))
                + tuple(offset - low_lag
                        for offset in subband_offsets(stage - 1, 2 * subband + 1, low_row)))

    offsets = np.array([subband_offsets(plan.stages, 0, int(row)) for row in rows])
    offsets -= offsets[:, -1:]
    return offsets - min(0, int(offsets.min()))


TRACK_RULES = {
    "fitted": unroll_tracks,
    "shares": unroll_tracks,
    "rows": row_fit_tracks,
    "middle": middle_tracks,
}


@dataclass
class Rows:
    """One level's searched rows and counts as the boxcar sees them."""

    values: np.ndarray
    sample_counts: np.ndarray
    item_counts: np.ndarray
    grain_counts: np.ndarray


class Pipeline:
    """The model's S/N path for one beam, with any set of its sources made ideal.

    The transform's rows are taken as the exact sums along its quantized
    tracks, which they equal while no far-stage shift is set. The model
    check in the test compares the two on the checked pulses."""

    def __init__(self, config, rule="fitted"):
        self.config = config
        self.plan = compute_plan(config.channels, config.delay, config.top_frequency,
                                 config.bottom_frequency, fit=rule != "shares")
        self.quantized = {}
        self.ideal = {}
        for level in range(NUM_LEVELS):
            searched = np.arange(self.first_row(level), config.delay)
            self.quantized[level] = TRACK_RULES[rule](self.plan, searched)
            self.ideal[level] = np.stack([
                np.rint(channel_delays(config.channels, *BAND, row << level)).astype(np.int64)
                for row in searched])
        self.grain_cache = {}
        self.count_cache = {}

    def first_row(self, level):
        return self.plan.level_low_row(level) if level else 0

    def clean(self, power, ideal):
        """Cleaned samples in LSB, their weights and the expected variance of a cleaned
        sample in each grain, level 0.

        The expected variance is the mean over channels of the square of the gain that
        nsp_rfi applies, in LSB per noise sigma, taken from its state in each grain."""
        grains = power.shape[1] // GRAIN_SAMPLES
        if ideal:
            weights = np.ones(power.shape, dtype=np.int64)
            normalized = (power - NOISE_MEAN) / NOISE_SIGMA
            return (CLEAN_SIGMA * subtract_zero_dm(normalized, weights), weights,
                    np.full(grains, CLEAN_SIGMA ** 2))
        cleaner = Cleaner(self.config)
        present = np.ones((power.shape[0], GRAIN_SAMPLES), dtype=bool)
        values, weights, spreads = [], [], []
        for grain in range(grains):
            samples = power[:, grain * GRAIN_SAMPLES:(grain + 1) * GRAIN_SAMPLES]

            # Take the spread that the grain scales by, seeded or stored
            spread = cleaner.spread
            if not cleaner.seeded.all():
                _, seed_spread, _ = grain_estimates(samples, present)
                spread = np.where(cleaner.seeded, cleaner.spread, seed_spread)
            spreads.append(spread)
            grain_values, grain_weights = cleaner.grain(samples, present)
            values.append(grain_values)
            weights.append(grain_weights)

        # Find the gain of every channel and grain
        sigma = np.clip((np.stack(spreads) * SIGMA_FACTOR + (1 << 13)) >> 14, 1, SIGMA_LIMIT)
        mantissa, exponent = reciprocal(sigma)
        gain = NOISE_SIGMA * 256.0 * mantissa / 2.0 ** (11 + exponent)
        values = np.concatenate(values, axis=1)
        weights = np.concatenate(weights, axis=1)
        return zero_dm(values, weights), weights, np.mean(gain ** 2, axis=1)

    def grain_counts(self, weights, level):
        """Grain-resolved counts of the weight plane, [rows, items]."""
        key = (level, weights.tobytes())
        if key not in self.grain_cache:
            samples = GRAIN_SAMPLES >> level
            channel_items = weights.reshape(weights.shape[0], -1, GRAIN_SAMPLES).sum(axis=2)
            counts = row_counts(self.plan, channel_items, samples)
            self.grain_cache[key] = counts[self.first_row(level):]
        return self.grain_cache[key]

    def rows(self, values, weights, level, ideal_tracks):
        """Searched rows of one level along quantized or ideal tracks."""
        samples = GRAIN_SAMPLES >> level
        if ideal_tracks:
            level_rows = decimate(track_sums(values, self.ideal[level]), level)
        else:
            level_rows = track_sums(decimate(values, level), self.quantized[level])
        key = (level, ideal_tracks, weights.tobytes())
        if key not in self.count_cache:
            if ideal_tracks:
                self.count_cache[key] = decimate(track_sums(weights, self.ideal[level]), level)
            else:
                self.count_cache[key] = track_sums(decimate(weights, level),
                                                   self.quantized[level])
        sample_counts = self.count_cache[key]
        item_counts = sample_counts.reshape(sample_counts.shape[0], -1, samples).sum(axis=2)
        return Rows(level_rows, sample_counts, item_counts, self.grain_counts(weights, level))

    def noise(self, rows, level, ideal_counts):
        """Mean and variance codes that each item uses, [rows, items] each.

        Repeats the integer update of the boxcar's noise estimate for every
        item of the record at once, in Python integers because e^2 m can
        pass 63 bits."""
        config = self.config
        samples = GRAIN_SAMPLES >> level
        values = np.rint(rows.values).astype(np.int64)
        totals = values.reshape(values.shape[0], -1, samples).sum(axis=2).astype(object)
        counts = np.rint(rows.item_counts if ideal_counts else rows.grain_counts).astype(np.int64)
        mantissa, exponent = reciprocal(np.maximum(counts, 1))
        mantissa, exponent = mantissa.astype(object), exponent.astype(object)
        seed_mean = config.noise_mean_seed & 0xFFFF
        seed_mean -= (seed_mean & 0x8000) << 1
        mean = np.full(values.shape[0], seed_mean, dtype=object)
        variance = np.full(values.shape[0], config.noise_var_seed, dtype=object)
        means, variances = [], []
        lag = HISTORY_SAMPLES // samples
        span = settle_span(config.noise_settle)
        for item in range(counts.shape[1]):
            means.append(mean)
            variances.append(variance)

            # Take the item just beyond the widest window, once nsp_rfi has settled
            lagged = item - lag
            place = lagged - settle_span(config.rfi_settle)
            if lagged < 0 or place < 0:
                continue
            shift = min(config.noise_shift, 15)
            if place < span:
                shift = min(shift, (place + 1).bit_length() - 1)
            total = totals[:, lagged]
            error = 256 * total - samples * mean
            nu = np.minimum((error * error * mantissa[:, lagged]
                             + (1 << (14 + exponent[:, lagged]))) >> (15 + exponent[:, lagged]),
                            VARIANCE_MAX)
            nu = np.minimum(nu, NOISE_CLIP * variance)
            update = counts[:, lagged] > 0
            mean = np.where(update, mean + shift_round((total << (5 + level)) - mean, shift),
                            mean)
            variance = np.where(update, variance + shift_round(nu - variance, shift), variance)
        return (np.stack(means, axis=1).astype(np.float64),
                np.stack(variances, axis=1).astype(np.float64))

    def best(self, rows, level, mean, variance, ideal_counts, ideal_rounding):
        """Highest S/N among the windows of a level that the boxcar searches and that end
        at or after SEARCH_FROM, the comparison rule of the accuracy check."""
        config = self.config
        samples = GRAIN_SAMPLES >> level
        row_count, length = rows.values.shape
        sweeps = (np.arange(row_count) + self.first_row(level)) << level
        prefix = np.concatenate([np.zeros((row_count, 1)), np.cumsum(rows.values, axis=1)],
                                axis=1)
        count_prefix = np.concatenate([np.zeros((row_count, 1)),
                                       np.cumsum(rows.sample_counts, axis=1)], axis=1)
        grain_prefix = np.concatenate([np.zeros((row_count, 1), dtype=np.int64),
                                       np.cumsum(rows.grain_counts, axis=1)], axis=1)
        rfi_samples = GRAIN_SAMPLES * settle_span(config.rfi_settle)
        best = 0.0
        for index, width in enumerate(WIDTHS):
            # Find the aligned counts of every item and of the item before it
            if width < samples:
                aligned = 256 * rows.grain_counts // samples
            else:
                items = width // samples
                start = np.maximum(np.arange(1, grain_prefix.shape[1]) - items, 0)
                aligned = 256 * (grain_prefix[:, 1:] - grain_prefix[:, start]) // width
            previous = np.concatenate([np.zeros((row_count, 1), dtype=np.int64),
                                       aligned[:, :-1]], axis=1)

            # Place every window that the width evaluates
            ends = np.arange(width - 1, length)
            ends = ends[((ends + 1) << level) - 1 >= SEARCH_FROM]
            if index >= WIDE_WIDTH_INDEX:
                ends = ends[ends % samples == samples - 1]
            if not len(ends):
                continue
            items = ends // samples
            last = ends % samples == samples - 1
            count = np.where(last, aligned[:, items], np.maximum(aligned[:, items],
                                                                 previous[:, items]))
            if ideal_counts:
                valid = count_prefix[:, ends + 1] - count_prefix[:, ends + 1 - width]
                count = 256 * valid / width

            # Form the S/N of the searched windows
            box = prefix[:, ends + 1] - prefix[:, ends + 1 - width]
            scale = variance[:, items] / 65536.0 * count / 256.0 * width
            searched = ((aligned[:, items] >= 256 * config.min_count)
                        & (((ends + 1) << level)[None, :]
                           >= (sweeps[:, None] + (width << level) + rfi_samples))
                        & (scale > 0))
            value = (box - width * mean[:, items] / 256.0) / np.sqrt(np.where(searched, scale, 1))
            if not ideal_rounding:
                value = np.clip(np.floor(value * SNR_SCALE + 0.5), 0, 65535) / SNR_SCALE
            best = max(best, float(np.where(searched, value, 0).max()))
        return best


class Beam:
    """One pulse's record, with the cleaned samples and rows of each variant kept for reuse."""

    def __init__(self, pipeline, power, quiet_power):
        self.pipeline = pipeline
        self.power = {False: power, True: quiet_power}
        self.cleaned = {}
        self.levels = {}
        self.estimates = {}

    def rows(self, quiet, ideal_cleaning, ideal_tracks, level):
        key = (quiet, ideal_cleaning, ideal_tracks, level)
        if key not in self.levels:
            if (quiet, ideal_cleaning) not in self.cleaned:
                self.cleaned[(quiet, ideal_cleaning)] = self.pipeline.clean(self.power[quiet],
                                                                           ideal_cleaning)
            values, weights, _ = self.cleaned[(quiet, ideal_cleaning)]
            self.levels[key] = self.pipeline.rows(values, weights, level, ideal_tracks)
        return self.levels[key]

    def variance(self, ideal_cleaning):
        """Expected variance code of a cleaned sample in each grain."""
        self.rows(False, ideal_cleaning, False, 0)
        return self.cleaned[(False, ideal_cleaning)][2] * 65536.0

    def snr(self, ideal=()):
        """Highest S/N of the beam with the named sources made ideal.

        With "noise" in ideal the noise estimate is mean 0 and the expected
        variance of the cleaned samples. With "noise_quiet" it is the model's
        own estimate run on the same noise without the pulse."""
        pipeline = self.pipeline
        cleaning, tracks, counts = ("cleaning" in ideal, "tracks" in ideal, "counts" in ideal)
        best = 0.0
        for level in range(NUM_LEVELS):
            rows = self.rows(False, cleaning, tracks, level)
            if "noise" in ideal:
                mean = np.zeros(rows.grain_counts.shape)
                variance = np.broadcast_to(self.variance(cleaning), rows.grain_counts.shape)
            else:
                key = ("noise_quiet" in ideal, cleaning, tracks, counts, level)
                if key not in self.estimates:
                    self.estimates[key] = pipeline.noise(self.rows(*key[:3], level), level,
                                                         counts)
                mean, variance = self.estimates[key]
            best = max(best, pipeline.best(rows, level, mean, variance, counts,
                                           "rounding" in ideal))
        return best


def model_snr(config, power):
    """Highest hit S/N of the integer model's transform and boxcar over the record, and the
    transform's searched rows and counts of each level."""
    plan = compute_plan(config.channels, config.delay, config.top_frequency,
                        config.bottom_frequency)
    values, weights = clean_span(Cleaner(config), power, np.ones(power.shape, dtype=bool),
                                 restart=True)
    best = 0
    outputs = {}
    for level in range(NUM_LEVELS):
        samples = GRAIN_SAMPLES >> level
        first_row = plan.level_low_row(level) if level else 0
        transform = Transform(plan, level, config.far_shift)
        boxcar = Boxcar(config, level, first_row, config.delay - first_row)
        level_values, level_weights = decimate(values, level), decimate(weights, level)
        rows, counts = [], []
        for grain in range(GRAINS):
            window = slice(grain * samples, (grain + 1) * samples)
            item_rows, item_counts = transform.step(level_values[:, window],
                                                    level_weights[:, window].sum(axis=1))
            hits = boxcar.step(grain, item_rows[first_row:], item_counts[first_row:])
            best = max([best] + [hit.snr for hit in hits])
            rows.append(item_rows[first_row:])
            counts.append(item_counts[first_row:])
        outputs[level] = (np.concatenate(rows, axis=1), np.stack(counts, axis=1))
    return best / SNR_SCALE, outputs


def reference_snr(power):
    """Best floating-point detection near the pulse, as in the accuracy check."""
    weights = np.ones(power.shape)
    data = subtract_zero_dm((power - NOISE_MEAN) / NOISE_SIGMA, weights)
    return max(detection.snr for detection in search(data, weights, DELAY, *BAND,
                                                      first_time=SEARCH_FROM))


def error_cells(errors, detected, strong):
    """Worst error, mean magnitude, mean, worst error of the detected pulses and mean magnitude
    of the strong pulses, in percent."""
    worst = errors[np.argmax(np.abs(errors))]
    worst_detected = errors[detected][np.argmax(np.abs(errors[detected]))]
    return (f"{100 * worst:+7.1f}% {100 * np.mean(np.abs(errors)):7.1f}% "
            f"{100 * np.mean(errors):+7.1f}% {100 * worst_detected:+7.1f}% "
            f"{100 * np.mean(np.abs(errors[strong])):7.1f}%")


def test_snr_sources():
    config = accuracy_config(1)
    pipeline = Pipeline(config)
    others = {rule: Pipeline(config, rule) for rule in TRACK_RULES if rule != "fitted"}
    variants = {"model": ()}
    variants.update({source: (source,) for source in SOURCES})
    variants["noise_quiet"] = ("noise_quiet",)
    variants["ideal"] = SOURCES
    variants.update({f"alone_{source}": tuple(other for other in SOURCES if other != source)
                     for source in SOURCES})
    errors = {name: [] for name in list(variants) + list(others)}
    references = []
    cases = population()
    print(f"measuring {len(cases)} pulses, seeds {SEED} to {SEED + len(cases) - 1}", flush=True)
    for number, pulse in enumerate(cases):
        seed = SEED + number
        power, _ = inject(np.random.default_rng(seed), CHANNELS, GRAINS * GRAIN_SAMPLES,
                          pulse, *BAND, mean=NOISE_MEAN, sigma=NOISE_SIGMA)
        quiet = Pulse(sweep=pulse.sweep, width=pulse.width, end_time=END_TIME, snr=0.0)
        quiet_power, _ = inject(np.random.default_rng(seed), CHANNELS,
                                GRAINS * GRAIN_SAMPLES, quiet, *BAND, mean=NOISE_MEAN,
                                sigma=NOISE_SIGMA)
        reference = reference_snr(power)
        references.append(reference)
        beam = Beam(pipeline, power, quiet_power)
        results = {name: beam.snr(ideal) for name, ideal in variants.items()}
        for rule, other in others.items():
            results[rule] = Beam(other, power, quiet_power).snr(variants["alone_tracks"])

        # Check the measurement against the model on pulses that it reports
        if number in CHECKED:
            reported, outputs = model_snr(config, power)
            threshold = config.cand_threshold / SNR_SCALE
            expected = results["model"] if results["model"] >= threshold else 0.0
            assert expected == reported, \
                f"pulse {number}: measurement gives {results['model']}, model {reported}"
            for level, (rows, counts) in outputs.items():
                measured = beam.rows(False, False, False, level)
                assert np.array_equal(rows, measured.values), \
                    f"pulse {number}: transform rows differ from track sums at level {level}"
                assert np.array_equal(counts, measured.grain_counts), \
                    f"pulse {number}: transform counts differ from the weight plane at " \
                    f"level {level}"

        # Check the all-ideal end against the reference
        assert abs(results["ideal"] / reference - 1) < 1e-9, \
            f"pulse {number}: ideal measurement gives {results['ideal']}, reference {reference}"

        for name, snr in results.items():
            errors[name].append(snr / reference - 1)
        print(f"pulse {number:2d}: sweep {pulse.sweep:3d}, width {pulse.width:3d}, S/N "
              f"{pulse.snr:2.0f}, reference {reference:6.2f}, model {results['model']:6.2f} "
              f"({100 * errors['model'][-1]:+5.1f}%), with ideal "
              + ", ".join(f"{name} {100 * errors[name][-1]:+5.1f}%"
                          for name in SOURCES + ("noise_quiet",)),
              flush=True)

    # Print the error with each source made ideal
    errors = {name: np.array(values) for name, values in errors.items()}
    detected = np.array(references) >= DETECTED_SNR
    strong = np.array([pulse.snr == max(PULSE_SNRS) for pulse in cases])
    print(f"{detected.sum()} pulses reach reference S/N {DETECTED_SNR:.0f}", flush=True)
    print(f"{'Source made ideal':44s}   Worst    Mean |e|  Mean e  Worst at {DETECTED_SNR:.0f}  "
          f"At S/N {max(PULSE_SNRS):.0f}")
    rows = [("None (the model)", "model")] + [(LABELS[source], source) for source in SOURCES]
    rows += [("Noise estimate without the pulse", "noise_quiet"),
             ("All of them (the reference)", "ideal")]
    for label, name in rows:
        print(f"{label:44s} {error_cells(errors[name], detected, strong)}")

    # Print the error of each source alone, every other one made ideal
    print(f"{'Source alone':44s}   Worst    Mean |e|  Mean e  Worst at {DETECTED_SNR:.0f}  "
          f"At S/N {max(PULSE_SNRS):.0f}")
    for source in SOURCES:
        print(f"{LABELS[source]:44s} {error_cells(errors['alone_' + source], detected, strong)}")

    # Print the model's and the tracks' worst error per width among the detected pulses
    widths = np.array([pulse.width for pulse in cases])
    for width in PULSE_WIDTHS:
        chosen = detected & (widths == width)
        if chosen.any():
            worst = errors["model"][chosen][np.argmax(np.abs(errors["model"][chosen]))]
            tracks = errors["alone_tracks"][chosen][
                np.argmax(np.abs(errors["alone_tracks"][chosen]))]
            rules = ", ".join(
                f"{rule} {100 * errors[rule][chosen][np.argmax(np.abs(errors[rule][chosen]))]:+.1f}%"
                for rule in others)
            print(f"width {width:3d}: {chosen.sum()} detected pulses, worst {100 * worst:+.1f}%, "
                  f"tracks alone {100 * tracks:+.1f}%, other rules alone: {rules}", flush=True)

    # Print the tracks' loss at widths 1 to 4 under every split rule
    narrow = widths <= 4
    for rule, name in (("fitted", "alone_tracks"),) + tuple((rule, rule) for rule in others):
        loss = errors[name][narrow]
        print(f"split rule {rule:7s}: widths 1 to 4, mean {100 * loss.mean():+.1f}%, worst "
              f"{100 * loss.min():+.1f}%, worst at reference S/N {DETECTED_SNR:.0f} "
              f"{100 * errors[name][narrow & detected].min():+.1f}%", flush=True)

    # Show how far the single swaps fall short of adding up
    shares = sum(errors["model"] - errors[source] for source in SOURCES)
    interaction = errors["model"] - errors["ideal"] - shares
    print(f"largest interaction between sources {100 * np.abs(interaction).max():.1f}% of S/N",
          flush=True)

"""Floating-point reference search"""

from dataclasses import dataclass

import numpy as np

from .boxcar import NARROW_WIDTHS
from .config import GRAIN_SAMPLES, NUM_LEVELS, WIDTHS
from .plan import channel_edges


def channel_delays(channels, top_frequency, bottom_frequency, sweep):
    """Ideal f^-2 delay of every channel's bottom edge for a sweep across the band.

    Row dt of the transform sweeps dt samples from the top edge of the band
    to the bottom edge, with time referenced to the bottom edge, as in
    "Recursion" in the Transform section of the Novara-SPS specification.
    """
    edges = channel_edges(channels, top_frequency, bottom_frequency)
    band = edges[-1] ** -2.0 - edges[0] ** -2.0
    return sweep * (edges[-1] ** -2.0 - edges[1:] ** -2.0) / band


@dataclass
class Pulse:
    """An injected pulse: sweep in input samples, width in input samples,
    end time at the bottom edge of the band and S/N of its ideal boxcar. An aligned pulse
    starts on a whole sample in every channel, along the reference's rounded sweep."""

    sweep: float
    width: int
    end_time: float
    snr: float
    aligned: bool = False


def inject(rng, channels, samples, pulse, top_frequency, bottom_frequency, mean=2000.0,
           sigma=50.0):
    """Return (power [channels, samples] as 16-bit integers, noise-free pulse in sigma units).

    The pulse is a top hat of pulse.width samples in every channel, ending at
    pulse.end_time minus the channel's delay, rounded to a whole sample for an
    aligned pulse. Fractional positions share their amplitude between
    neighbouring samples by overlap, so the power is integrated over each
    sample. The amplitude is chosen so that the ideal dedispersed boxcar
    reaches pulse.snr.
    """
    delays = channel_delays(channels, top_frequency, bottom_frequency, pulse.sweep)
    if pulse.aligned:
        delays = np.rint(delays)
    amplitude = pulse.snr / np.sqrt(channels * pulse.width)
    profile = np.zeros((channels, samples))
    edges = np.arange(samples + 1, dtype=np.float64)
    for channel in range(channels):
        start = pulse.end_time + 1 - pulse.width - delays[channel]
        stop = start + pulse.width
        overlap = np.clip(np.minimum(edges[1:], stop) - np.maximum(edges[:-1], start), 0, 1)
        profile[channel] = amplitude * overlap
    noise = rng.normal(0.0, 1.0, size=(channels, samples))
    power = np.round(mean + sigma * (noise + profile))
    return np.clip(power, 0, 65535).astype(np.int64), profile


def dedisperse(data, weights, sweeps, top_frequency, bottom_frequency):
    """Brute-force dedispersion along rounded ideal sweeps.

    data and weights are [channels, time] in units of the noise sigma.
    Returns (series [len(sweeps), time], counts [len(sweeps), time]), the
    sum and the valid channel count along each sweep, time at the bottom
    edge.
    """
    channels, length = data.shape
    series = np.zeros((len(sweeps), length))
    counts = np.zeros((len(sweeps), length))
    for index, sweep in enumerate(sweeps):
        delays = np.rint(channel_delays(channels, top_frequency, bottom_frequency, sweep))
        for channel in range(channels):
            shift = int(delays[channel])
            if shift >= length:
                continue
            series[index, shift:] += data[channel, :length - shift]
            counts[index, shift:] += weights[channel, :length - shift]
    return series, counts


@dataclass
class Detection:
    level: int
    sweep: int
    time: int
    width: int
    snr: float


def subtract_zero_dm(data, weights):
    """Remove each time sample's mean over its valid channels, in floating point.

    The reference applies the same zero-DM step as "Zero-DM subtraction" in
    the Cleaning section, because the step removes a share of a dispersed
    pulse (about its width over its sweep) that the search cannot get back.
    """
    valid = weights > 0
    count = valid.sum(axis=0)
    mean = np.where(count > 0, np.where(valid, data, 0).sum(axis=0) / np.maximum(count, 1), 0)
    return np.where(valid, data - mean[None, :], 0.0)


def search(data, weights, delay, top_frequency, bottom_frequency, first_time=0):
    """Search every level's sweeps with the boxcar grid of the design, in floating point.

    Follows "Recursion" in the Transform section and "Widths" in the Search
    section of the Novara-SPS specification for the grid: level L has rows
    0 (or D/2) to D - 1 with sweep dt 2^L, and widths 1 to 256 samples of the
    level, the widths from 64 up ending only at the last sample of an item.
    A window's S/N is its sum over the square root of its valid count.
    Returns the best detection of each level, time in input samples
    (last input sample of the window), ignoring windows that end before
    first_time.
    """
    best = []
    channels, length = data.shape
    for level in range(NUM_LEVELS):
        first_row = 0 if level == 0 else delay // 2
        sweeps = [row << level for row in range(first_row, delay)]
        series, counts = dedisperse(data, weights, sweeps, top_frequency, bottom_frequency)
        factor = 1 << level
        usable = length // factor * factor
        series = series[:, :usable].reshape(len(sweeps), -1, factor).sum(axis=2)
        counts = counts[:, :usable].reshape(len(sweeps), -1, factor).sum(axis=2)
        prefix = np.concatenate([np.zeros((len(sweeps), 1)), np.cumsum(series, axis=1)], axis=1)
        count_prefix = np.concatenate([np.zeros((len(sweeps), 1)), np.cumsum(counts, axis=1)],
                                      axis=1)
        level_best = None
        for index, width in enumerate(WIDTHS):
            if width > series.shape[1]:
                break
            box = prefix[:, width:] - prefix[:, :-width]
            valid = count_prefix[:, width:] - count_prefix[:, :-width]
            snr = np.where(valid > 0, box / np.sqrt(np.maximum(valid, 1)), 0.0)
            end_times = (np.arange(width, series.shape[1] + 1) * factor) - 1
            snr[:, end_times < first_time] = 0.0

            # Evaluate wide widths only at the last sample of an item, as the boxcar does
            if index >= NARROW_WIDTHS:
                snr[:, (end_times + 1) % GRAIN_SAMPLES != 0] = 0.0
            row, column = np.unravel_index(np.argmax(snr), snr.shape)
            candidate = Detection(level, sweeps[row], int(end_times[column]), index,
                                  float(snr[row, column]))
            if level_best is None or candidate.snr > level_best.snr:
                level_best = candidate
        best.append(level_best)
    return best

"""S/N accuracy check"""

from dataclasses import dataclass

import numpy as np

from .config import GRAIN_SAMPLES, Config
from .dedisperse import Pulse, inject, search, subtract_zero_dm
from .model import Model
from .packets import packet_stream
from .rfi import settle_span

BAND = (1450.0, 1150.0)
CHANNELS = 256
DELAY = 64
NOISE_MEAN = 2000.0
NOISE_SIGMA = 50.0
TOLERANCE = 0.05
CHECKED_SNR = 10.0
REFERENCE_WINDOW = 64
SNR_SCALE = 64.0
RFI_SETTLE = 5
LATE_END = 768
SETTLE_MARGIN = 4
TAIL_SAMPLES = 240
PULSE_SNRS = (10.0, 15.0, 25.0, 50.0)
PULSE_WIDTHS = (1, 2, 4, 8, 16, 32, 64, 128, 256)
PULSE_SWEEPS = (20, 45, 90, 120, 150, 200, 240, 60, 100)
WIDE_WIDTH = 64
WIDE_SWEEPS = (150, 200, 240, 240)
FRACTIONS = (0.5, 0.25, 0.75, 0.375)
EXTRA_PULSES = ((45, 2, 15.0, True), (150, 4, 15.0, False), (90, 8, 25.0, True),
                (200, 16, 25.0, False))
SET_BEAMS = 4


def accuracy_config(beams):
    """Settings of the accuracy check.

    The channel statistics move slowly, because a shift of 4 costs 4 to 7% of S/N at this
    size. nsp_rfi settles over 2^RFI_SETTLE grains, and the boxcar keeps its seeds, which
    hold the variance of a cleaned sample, so NOISE_SETTLE is 0.
    """
    return Config(beams=beams, channels=CHANNELS, delay=DELAY, span=8, clip_threshold=96,
                  mean_shift=8, spread_shift=8, spread_low=0, spread_high=65535,
                  excision_limit=8, mask_hold=0, cand_threshold=7 * 64,
                  trigger_threshold=9 * 64, min_count=CHANNELS // 2, link_sweep=16,
                  link_time=32, link_width=3, noise_var_seed=256 << 16, noise_mean_seed=0,
                  noise_shift=10, rfi_settle=RFI_SETTLE, noise_settle=0,
                  top_frequency=BAND[0], bottom_frequency=BAND[1])


def settled_end(sweep, width):
    """Earliest end time at which a pulse's own window is searched after a PRIME at grain 0."""
    return GRAIN_SAMPLES * settle_span(RFI_SETTLE) + sweep + width - 1 + SETTLE_MARGIN


def population():
    """Every pulse of the check, one per S/N and width and four more just after the settle spans.

    Pulses alternate between sample-aligned, along the reference's rounded sweep, and arriving
    at a fractional time with their power integrated over each sample. Every third pulse ends
    just after the settle spans and the others at LATE_END. The sweeps turn so that every
    level's range is reached at every S/N, and the wide pulses take the largest sweeps,
    because zero-DM subtraction takes most of a wide pulse at a small sweep.
    """
    pulses = []
    for snr_index, snr in enumerate(PULSE_SNRS):
        for index, width in enumerate(PULSE_WIDTHS):
            turn = index + snr_index
            sweep = PULSE_SWEEPS[turn % len(PULSE_SWEEPS)]
            if width >= WIDE_WIDTH:
                sweep = WIDE_SWEEPS[snr_index]
            aligned = turn % 2 == 0
            end = settled_end(sweep, width) if turn % 3 == 1 else LATE_END
            if not aligned:
                end += FRACTIONS[turn % len(FRACTIONS)]
            pulses.append(Pulse(sweep=sweep, width=width, end_time=end, snr=snr,
                                aligned=aligned))
    for turn, (sweep, width, snr, aligned) in enumerate(EXTRA_PULSES):
        end = settled_end(sweep, width) + (0 if aligned else FRACTIONS[turn % len(FRACTIONS)])
        pulses.append(Pulse(sweep=sweep, width=width, end_time=end, snr=snr, aligned=aligned))
    return pulses


SETS = tuple(f"set{index}" for index in range(-(-len(population()) // SET_BEAMS)))


def pulse_set(name):
    """The pulses of one set, one beam each, dealt in turn so that every set holds every S/N."""
    return population()[SETS.index(name)::len(SETS)]


@dataclass
class Sweep:
    """One set's configuration, powers [beam, channel, sample], pulses and length in grains."""

    config: Config
    power: np.ndarray
    pulses: list
    grains: int


def sweep_input(name, seed=7):
    """The configuration, the powers [beam, channel, sample] and the pulses of one set."""
    pulses = pulse_set(name)
    grains = -(-int(max(pulse.end_time for pulse in pulses) + TAIL_SAMPLES) // GRAIN_SAMPLES)
    rng = np.random.default_rng(seed)
    power = np.zeros((len(pulses), CHANNELS, grains * GRAIN_SAMPLES), dtype=np.int64)
    for beam, pulse in enumerate(pulses):
        power[beam], _ = inject(rng, CHANNELS, grains * GRAIN_SAMPLES, pulse, *BAND,
                                mean=NOISE_MEAN, sigma=NOISE_SIGMA)
    return Sweep(accuracy_config(len(pulses)), power, pulses, grains)


def references(power, pulses):
    """Best floating-point detection of each beam after zero-DM, among the windows that end no
    more than REFERENCE_WINDOW samples before the pulse's end."""
    found = []
    for beam_power, pulse in zip(power, pulses):
        weights = np.ones(beam_power.shape)
        data = subtract_zero_dm((beam_power - NOISE_MEAN) / NOISE_SIGMA, weights)
        first = int(np.floor(pulse.end_time)) - REFERENCE_WINDOW
        found.append(max(search(data, weights, DELAY, *BAND, first_time=first),
                         key=lambda detection: detection.snr))
    return found


def model_snr(config, power):
    """Highest candidate S/N of each beam in the reference model."""
    results = Model(config).run(packet_stream(config, power))
    best = {}
    for candidate in results.candidates:
        best[candidate.beam] = max(best.get(candidate.beam, 0.0), candidate.snr / SNR_SCALE)
    return best


def compare(pulses, reference, reported, log):
    """Return the lines of the checked pulses whose reported S/N misses the reference by more
    than TOLERANCE, and the number of pulses checked.

    A pulse is checked when its reference S/N reaches CHECKED_SNR. Zero-DM subtraction takes
    most of a wide pulse at a small sweep, in the reference as in the block.
    """
    misses = []
    checked = 0
    for beam, (pulse, detection) in enumerate(zip(pulses, reference)):
        snr = reported.get(beam)
        error = (snr / detection.snr - 1) if snr else -1.0
        kind = "aligned" if pulse.aligned else "fractional"
        line = (f"beam {beam}: {kind} pulse, sweep {pulse.sweep}, width {pulse.width}, end "
                f"{pulse.end_time}, injected S/N {pulse.snr:.0f}, reference "
                f"{detection.snr:.2f} at level {detection.level}, reported {snr or 0:.2f}, "
                f"error {100 * error:+.1f}%")
        if detection.snr < CHECKED_SNR:
            log(line + ", not checked")
            continue
        checked += 1
        log(line)
        if abs(error) > TOLERANCE:
            misses.append(line)
    return misses, checked

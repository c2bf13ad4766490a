"""Transform tracks against the reference's rounded ideal sweeps"""

import functools
import pathlib
import re

import numpy as np

from nspmodel.dedisperse import channel_delays
from nspmodel.plan import compute_plan, unroll_tracks

DOC = pathlib.Path(__file__).resolve().parents[3] / "doc" / "transform.rst"
PLANS = (
    ("Top size", 4096, 4096, 1500.0, 1200.0),
    ("Accuracy check", 256, 64, 1450.0, 1150.0),
    ("Top-level tests", 256, 128, 1500.0, 1200.0),
    ("Top-level tests", 64, 64, 1500.0, 1200.0),
)


@functools.lru_cache(maxsize=None)
def deviations(channels, delay, top, bottom, level, fit=True):
    """Worst and rms deviation, in input samples, of every searched track of a level from the
    rounded ideal sweep, channel by channel, the rms about each track's mean deviation, and
    the share of channels off each track's most common deviation."""
    plan = compute_plan(channels, delay, top, bottom, fit=fit)
    rows = np.arange(plan.level_low_row(level) if level else 0, delay)
    worst, total, centred, off, count = 0, 0.0, 0.0, 0, 0
    for chunk in np.array_split(rows, max(1, len(rows) // 256)):
        offsets = unroll_tracks(plan, chunk) << level
        ideal = np.rint(np.stack([channel_delays(channels, top, bottom, row << level)
                                  for row in chunk]))
        difference = offsets - ideal
        worst = max(worst, int(np.abs(difference).max()))
        total += float((difference ** 2).sum())
        centred += float(((difference - difference.mean(axis=1, keepdims=True)) ** 2).sum())
        shifted = (difference - difference.min(axis=1, keepdims=True)).astype(np.int64)
        common = np.array([np.bincount(row).max() for row in shifted])
        off += int(channels * len(chunk) - common.sum())
        count += difference.size
    return worst, np.sqrt(total / count), np.sqrt(centred / count), 100.0 * off / count


def documented():
    """Rows of the track table in the Transform section, as (channels, D, band, level) to
    (worst, rms, centred rms, percent off the common deviation)."""
    text = DOC.read_text()
    section = text[text.index("Track accuracy"):]
    section = section[:section.index("\n\n\n") if "\n\n\n" in section else len(section)]
    rows = re.findall(
        r"\* - [^\n]+\n\s+- ([\d,]+)\n\s+- ([\d,]+)\n\s+- ([\d.]+) to ([\d.]+) MHz\n"
        r"\s+- (\d)\n\s+- (\d+)\n\s+- ([\d.]+)\n\s+- ([\d.]+)\n\s+- ([\d.]+)%", section)
    table = {}
    for channels, delay, top, bottom, level, worst, rms, centred, off in rows:
        key = (int(channels.replace(",", "")), int(delay.replace(",", "")), float(top),
               float(bottom), int(level))
        table[key] = (int(worst), float(rms), float(centred), float(off))
    return table


def test_track_table():
    table = documented()
    assert len(table) == 3 * len(PLANS), f"the track table has {len(table)} rows"
    for name, channels, delay, top, bottom in PLANS:
        for level in range(3):
            worst, rms, centred, off = deviations(channels, delay, top, bottom, level)
            print(f"{name}, {channels} channels, D = {delay}, {top:.0f} to {bottom:.0f} MHz, "
                  f"level {level}: worst {worst}, rms {rms:.2f}, about the track's mean "
                  f"{centred:.2f} input samples, {off:.1f}% of channels off the common "
                  f"deviation", flush=True)
            expected = table[(channels, delay, top, bottom, level)]
            assert expected[0] == worst and abs(expected[1] - rms) < 0.006 and \
                abs(expected[2] - centred) < 0.006 and abs(expected[3] - off) < 0.06, \
                f"the table gives {expected} for {name} at level {level}"


def test_fit_against_shares():
    """The fitted ratios must put fewer channels off the common deviation at level 0 than the
    f^-2 shares do."""
    for name, channels, delay, top, bottom in PLANS:
        for level in range(3):
            fitted = deviations(channels, delay, top, bottom, level)
            shares = deviations(channels, delay, top, bottom, level, fit=False)
            print(f"{name}, {channels} channels, D = {delay}, level {level}: with the shares "
                  f"rms {shares[1]:.2f}, about the mean {shares[2]:.2f}, {shares[3]:.1f}% off, "
                  f"fitted rms {fitted[1]:.2f}, about the mean {fitted[2]:.2f}, "
                  f"{fitted[3]:.1f}% off", flush=True)
            if level == 0:
                assert fitted[3] < shares[3], f"{name}: the fit puts more channels off at level 0"

"""Transform tracks against the reference's rounded ideal sweeps"""

import pathlib
import re

import numpy as np

from nspmodel.dedisperse import channel_delays
from nspmodel.plan import RATIO_BITS, compute_plan, unroll_tracks

DOC = pathlib.Path(__file__).resolve().parents[3] / "doc" / "transform.rst"
PLANS = (
    ("Top size", 4096, 4096, 1500.0, 1200.0),
    ("Accuracy check", 256, 64, 1450.0, 1150.0),
    ("Top-level tests", 256, 128, 1500.0, 1200.0),
    ("Top-level tests", 64, 64, 1500.0, 1200.0),
)


def deviations(channels, delay, top, bottom, level):
    """Worst and rms deviation, in input samples, of every searched track of a level from the
    rounded ideal sweep, channel by channel, and the rms about each track's mean deviation."""
    plan = compute_plan(channels, delay, top, bottom)
    rows = np.arange(plan.level_low_row(level) if level else 0, delay)
    worst, total, centred, count = 0, 0.0, 0.0, 0
    for chunk in np.array_split(rows, max(1, len(rows) // 256)):
        offsets = unroll_tracks(plan, chunk) << level
        ideal = np.rint(np.stack([channel_delays(channels, top, bottom, row << level)
                                  for row in chunk]))
        difference = offsets - ideal
        worst = max(worst, int(np.abs(difference).max()))
        total += float((difference ** 2).sum())
        centred += float(((difference - difference.mean(axis=1, keepdims=True)) ** 2).sum())
        count += difference.size
    return worst, np.sqrt(total / count), np.sqrt(centred / count)


def documented():
    """Rows of the track table in the Transform section, as (channels, D, band, level) to
    (worst, rms, centred rms)."""
    text = DOC.read_text()
    section = text[text.index("Track accuracy"):]
    section = section[:section.index("\n\n\n") if "\n\n\n" in section else len(section)]
    rows = re.findall(
        r"\* - [^\n]+\n\s+- ([\d,]+)\n\s+- ([\d,]+)\n\s+- ([\d.]+) to ([\d.]+) MHz\n"
        r"\s+- (\d)\n\s+- (\d+)\n\s+- ([\d.]+)\n\s+- ([\d.]+)", section)
    table = {}
    for channels, delay, top, bottom, level, worst, rms, centred in rows:
        key = (int(channels.replace(",", "")), int(delay.replace(",", "")), float(top),
               float(bottom), int(level))
        table[key] = (int(worst), float(rms), float(centred))
    return table


def test_track_table():
    table = documented()
    assert len(table) == 3 * len(PLANS), f"the track table has {len(table)} rows"
    for name, channels, delay, top, bottom in PLANS:
        for level in range(3):
            worst, rms, centred = deviations(channels, delay, top, bottom, level)
            print(f"{name}, {channels} channels, D = {delay}, {top:.0f} to {bottom:.0f} MHz, "
                  f"level {level}: worst {worst}, rms {rms:.2f}, about the track's mean "
                  f"{centred:.2f} input samples", flush=True)
            expected = table[(channels, delay, top, bottom, level)]
            assert expected[0] == worst and abs(expected[1] - rms) < 0.006 and \
                abs(expected[2] - centred) < 0.006, \
                f"the table gives {expected} for {name} at level {level}"


def test_no_split_on_a_half():
    """Rounding half to even, or the remainder carried to the low half, would change a split only
    where dt r falls exactly on a half."""
    for name, channels, delay, top, bottom in PLANS:
        plan = compute_plan(channels, delay, top, bottom)
        halves = 0
        for stage in range(1, plan.stages + 1):
            for ratio, max_row in zip(plan.ratio[stage], plan.max_row[stage]):
                rows = np.arange(int(max_row) + 1, dtype=np.int64)
                fraction = (rows * int(ratio)) & ((1 << RATIO_BITS) - 1)
                halves += int((fraction == 1 << (RATIO_BITS - 1)).sum())
        print(f"{name}, {channels} channels, D = {delay}: {halves} splits on a half", flush=True)
        assert halves == 0

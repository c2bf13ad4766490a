"""Near history sizes of the full build against the need of every full mode."""

import pathlib
import re

from nspmodel.budget import NEAR_LEVEL_SLOTS, NEAR_LEVEL_WORDS, TOP_BAND, near_history_need
from nspmodel.plan import compute_plan

ROOT = pathlib.Path(__file__).resolve().parents[3]
PACKAGE = ROOT / "rtl" / "pkg" / "nsp_pkg.sv"

# Beams, channels and D of the full modes
MODES = ((64, 4096, 4096), (256, 1024, 1024), (16, 16384, 4096))

# Words in one row of 2,048-word macros across the tail banks and the pointer banks
TAIL_ROW_WORDS = 8 * 2048
POINTER_ROW_WORDS = 2 * 2048


def largest_need():
    words = [0, 0, 0]
    slots = [0, 0, 0]
    for beams, channels, delay in MODES:
        print(f"planning {beams} x {channels}, D = {delay}", flush=True)
        plan = compute_plan(channels, delay, *TOP_BAND)
        for level in range(3):
            level_words, level_slots = near_history_need(plan, level)
            words[level] = max(words[level], level_words * beams)
            slots[level] = max(slots[level], level_slots * beams)
    return words, slots


def package_rows(row_name):
    """Macro rows per level of the full build in the shared package, level 0 first."""
    full = PACKAGE.read_text().split("`else", 1)[1].split("`endif", 1)[0]
    rows = [int(count) for count in re.findall(rf"= (\d+) \* {row_name};", full)]
    assert len(rows) == 3, f"expected three {row_name} sizes in the full build, found {rows}"
    return tuple(rows)


def test_sizes_hold_every_mode_in_whole_macro_rows():
    words, slots = largest_need()
    for level in range(3):
        print(f"level {level}: {words[level]:,} tail words and {slots[level]:,} pointer words "
              f"needed, {NEAR_LEVEL_WORDS[level]:,} and {NEAR_LEVEL_SLOTS[level]:,} built",
              flush=True)
        assert NEAR_LEVEL_WORDS[level] % TAIL_ROW_WORDS == 0
        assert NEAR_LEVEL_SLOTS[level] % POINTER_ROW_WORDS == 0
        assert words[level] <= NEAR_LEVEL_WORDS[level] < words[level] + TAIL_ROW_WORDS
        assert slots[level] <= NEAR_LEVEL_SLOTS[level] < slots[level] + POINTER_ROW_WORDS


def test_model_sizes_match_the_near_package():
    print(f"reading {PACKAGE.name}", flush=True)
    assert tuple(rows * TAIL_ROW_WORDS for rows in package_rows("NearTailRowWords")) \
        == NEAR_LEVEL_WORDS
    assert tuple(rows * POINTER_ROW_WORDS for rows in package_rows("NearPointerRowWords")) \
        == NEAR_LEVEL_SLOTS

"""Transform plan"""

from dataclasses import dataclass

import numpy as np

RATIO_BITS = 16
RATIO_ONE = 1 << RATIO_BITS
ROW_FIELD_BITS = 13
BASE_FIELD_BITS = 22
DEPTH_FIELD_BITS = 5
EXTENT_TAIL_BITS = 22
EXTENT_POINTER_BITS = 20
FIT_STEPS = 40
FIT_BLOCK = 1 << 22


def round_ratio(dt, ratio):
    """Return round(dt x r) for r in unsigned Q0.16, halves rounded up.

    Follows "Recursion" in the Transform section of the Novara-SPS
    specification. Works on integers and on NumPy integer arrays alike.
    """
    return (dt * ratio + (RATIO_ONE >> 1)) >> RATIO_BITS


def channel_edges(channels, top_frequency, bottom_frequency):
    """Return the channels + 1 band edges, top of the band first.

    Follows "Computing the plan" in the Transform section of the Novara-SPS
    specification: channels are numbered from the top of the band and have equal widths.
    """
    step = (top_frequency - bottom_frequency) / channels
    return top_frequency - step * np.arange(channels + 1, dtype=np.float64)


def entry_index(channels, stage, subband):
    """Return the plan-table index of one subband of one stage (stage 1 first).

    Follows "Plan table" in the Transform section of the Novara-SPS
    specification.
    """
    return channels - (channels >> (stage - 1)) + subband


@dataclass
class Plan:
    """Per-stage plan arrays, index [stage][subband], stage 1 to log2(channels).

    Index 0 of every list is unused so that the list index is the stage number.
    """

    channels: int
    delay: int
    ratio: list
    max_row: list
    low_row: list
    base: list = None
    depth_log2: list = None
    near_words: list = None
    near_visits: list = None
    boxcar_beats: list = None
    region_beats: int = 0

    @property
    def stages(self):
        return self.channels.bit_length() - 1

    def level_low_row(self, level):
        """Lowest final row that a level searches."""
        return int(self.low_row[level][self.stages][0])

    def split(self, stage):
        """Return (dt_high, dt_low) tables of one stage, shape [subbands, rows].

        Row indices above a subband's largest row hold -1.
        """
        ratio = self.ratio[stage]
        max_row = self.max_row[stage]
        rows = int(max_row.max()) + 1
        dt = np.arange(rows, dtype=np.int64)[None, :]
        high = round_ratio(dt, ratio.astype(np.int64)[:, None])
        low = dt - high
        valid = dt <= max_row[:, None]
        return np.where(valid, high, -1), np.where(valid, low, -1)


def compute_plan(channels, delay, top_frequency, bottom_frequency, fit=True):
    """Compute the plan from the band edges the way host software does.

    Follows "Computing the plan" in the Transform section of the Novara-SPS
    specification. Each subband's ratio starts as its high half's share of its f^-2 delay,
    rounded to unsigned Q0.16, and is then fitted to the ideal sweeps unless fit is False,
    which the track measurements use for comparison. The final subband's largest row is D - 1
    and each child's largest row is the largest row its parent asks of it. Levels 1 and 2
    search final rows D/2 to D - 1, and each child's lowest row is the one
    its parent's lowest row asks of it. Both rules hold because dt_high and
    dt_low never decrease as dt grows.
    """
    stages = channels.bit_length() - 1
    edges = channel_edges(channels, top_frequency, bottom_frequency)
    ratio = [None] * (stages + 1)
    max_row = [None] * (stages + 1)
    low_row = [[None] * (stages + 1) for _ in range(3)]

    # Ratios per subband
    for stage in range(1, stages + 1):
        size = 1 << stage
        top = np.arange(0, channels, size)
        middle = top + size // 2
        bottom = top + size
        high_share = edges[middle] ** -2.0 - edges[top] ** -2.0
        whole = edges[bottom] ** -2.0 - edges[top] ** -2.0
        scaled = np.floor(high_share / whole * RATIO_ONE + 0.5).astype(np.int64)
        ratio[stage] = np.clip(scaled, 0, RATIO_ONE - 1)

    # Fit the ratios to the ideal sweeps, then place the rows again
    _place_rows(delay, ratio, max_row, low_row)
    if fit:
        ratio = fit_ratios(edges, delay, ratio, max_row)
        _place_rows(delay, ratio, max_row, low_row)
    plan = Plan(channels, delay, ratio, max_row, low_row)
    lay_out(plan)
    return plan


def replace_ratios(plan, ratios):
    """Return a copy of plan with the given ratios, its rows placed again and laid out.

    ratios maps (stage, subband) to an unsigned Q0.16 ratio. Follows "Computing the plan" in
    the Transform section of the Novara-SPS specification, by which any ratio gives a valid
    plan.
    """
    stages = plan.stages
    ratio = [None] + [np.array(plan.ratio[stage], dtype=np.int64)
                      for stage in range(1, stages + 1)]
    for (stage, subband), value in ratios.items():
        ratio[stage][subband] = value
    max_row = [None] * (stages + 1)
    low_row = [[None] * (stages + 1) for _ in range(3)]
    _place_rows(plan.delay, ratio, max_row, low_row)
    replaced = Plan(plan.channels, plan.delay, ratio, max_row, low_row)
    lay_out(replaced)
    return replaced


def _place_rows(delay, ratio, max_row, low_row):
    """Fill the largest and lowest rows of every subband, top down."""
    stages = len(ratio) - 1
    max_row[stages] = np.array([delay - 1], dtype=np.int64)
    low_row[0][stages] = np.array([0], dtype=np.int64)
    low_row[1][stages] = np.array([delay // 2], dtype=np.int64)
    low_row[2][stages] = np.array([delay // 2], dtype=np.int64)
    for stage in range(stages, 1, -1):
        max_row[stage - 1] = _child_rows(max_row[stage], ratio[stage])
        for level in range(3):
            low_row[level][stage - 1] = _child_rows(low_row[level][stage], ratio[stage])


def ratio_candidates(share, max_row):
    """Candidate ratios of every subband of a stage, shape [subbands, candidates].

    The candidates step away from the f^-2 share in both directions, nearest first, and reach
    a quarter of a sample at the subband's largest row.
    """
    step = RATIO_ONE // (4 * FIT_STEPS * np.maximum(max_row, 1)) + 1
    order = np.zeros(2 * FIT_STEPS + 1, dtype=np.int64)
    order[1::2] = -np.arange(1, FIT_STEPS + 1)
    order[2::2] = np.arange(1, FIT_STEPS + 1)
    return np.clip(share[:, None] + step[:, None] * order[None, :], 0, RATIO_ONE - 1)


def fit_ratios(edges, delay, share, max_row):
    """Return the ratio of every subband that brings its tracks closest to the ideal sweeps.

    Follows "Computing the plan" in the Transform section of the Novara-SPS specification.
    The stages are fitted bottom up, each on the tracks that the stages below it already
    give. A subband takes, among its candidates, the ratio with the least sum of squared
    deviations of its tracks over rows 0 to its largest row of the f^-2 plan. Below the last
    stage a track is compared with the ideal sweep of the subband's channels, referenced to
    the subband's bottom edge. The last stage compares with the reference's rounded ideal
    sweep about each track's mean deviation, because a deviation common to every channel
    only moves the row in time. Equal sums go to the candidate nearest the share.
    """
    stages = len(share) - 1
    inverse = edges ** -2.0
    candidates = [None] + [ratio_candidates(share[stage], max_row[stage])
                           for stage in range(1, stages + 1)]

    # Bound the rows that any candidate can ask of each stage
    bound = [0] * (stages + 1)
    bound[stages] = delay
    for stage in range(stages, 0, -1):
        top = bound[stage] - 1
        high = round_ratio(top, candidates[stage]).max()
        low = top - round_ratio(top, candidates[stage]).min()
        bound[stage - 1] = int(max(high, low)) + 1 if stage > 1 else 1

    # Fit each stage on the tracks of the stage below
    tracks = np.zeros((len(edges) - 1, 1, 1), dtype=np.int32)
    fitted = [None]
    for stage in range(1, stages + 1):
        size = 1 << stage
        subbands = (len(edges) - 1) >> stage
        rows = np.arange(bound[stage], dtype=np.int64)
        top = np.arange(subbands) * size
        channel = top[:, None] + np.arange(size)[None, :]
        bottom = top + size
        fraction = ((inverse[bottom][:, None] - inverse[channel + 1])
                    / (inverse[bottom] - inverse[top])[:, None])
        nearest = round_ratio(rows[None, :], share[stage][:, None])
        weighted = rows[None, :] <= max_row[stage][:, None]

        # Cost every split within a sample of the share's, a block of rows at a time
        costs = np.zeros((subbands, len(rows), 3))
        block = max(1, FIT_BLOCK // (subbands * size))
        for first in range(0, len(rows), block):
            part = slice(first, first + block)
            ideal = rows[None, part, None] * fraction[:, None, :]
            if stage == stages:
                ideal = np.rint(ideal)
            for index, offset in enumerate((-1, 0, 1)):
                high = np.clip(nearest[:, part] + offset, 0, rows[None, part])
                error = _merge_tracks(tracks, stage, high, rows[part]) - ideal
                cost = (error ** 2).sum(axis=2)
                if stage == stages:
                    cost -= error.sum(axis=2) ** 2 / size
                costs[:, part, index] = np.where(high - nearest[:, part] == offset, cost,
                                                 np.inf)

        # Pick the candidate of least cost over the weighted rows
        high = round_ratio(rows[None, None, :], candidates[stage][:, :, None])
        offset = high - nearest[:, None, :]
        inside = (np.abs(offset) <= 1) | ~weighted[:, None, :]
        taken = np.take_along_axis(costs[:, None, :, :], np.clip(offset + 1, 0, 2)[..., None],
                                   axis=3)[..., 0]
        total = np.where(weighted[:, None, :], taken, 0.0).sum(axis=2)
        total = np.where(inside.all(axis=2), total, np.inf)
        choice = np.argmin(total, axis=1)
        ratio = candidates[stage][np.arange(subbands), choice]
        fitted.append(ratio)
        if stage < stages:
            tracks = _merge_tracks(tracks, stage, round_ratio(rows[None, :], ratio[:, None]),
                                   rows)
    return fitted


def _merge_tracks(tracks, stage, high, rows):
    """Tracks of every subband of a stage, [subbands, rows, channels], from the tracks of the
    stage below and the high half's row of every row. Rows past a half's tracks are clipped,
    and the fit never takes them."""
    low = rows[None, :] - high
    if stage == 1:
        high_rows = np.zeros_like(high)
        low_rows = np.zeros_like(low)
    else:
        high_rows = np.minimum(high, tracks.shape[1] - 1)
        low_rows = np.minimum(low, tracks.shape[1] - 1)
    subband = np.arange(high.shape[0])[:, None]
    high_tracks = tracks[2 * subband, high_rows] + low[:, :, None].astype(np.int32)
    low_tracks = tracks[2 * subband + 1, low_rows]
    return np.concatenate([high_tracks, low_tracks], axis=2)


SAMPLE_ROWS_PER_BEAT = (3, 5, 4)
SAMPLE_ITEMS_PER_BEAT = (1, 1, 2)
TAIL_ENTRIES_PER_BEAT = (3, 5, 8)
TAIL_SLOTS = (8, 16, 32)
RING_ENTRIES_PER_BEAT = 9
RING_SLOTS = (64, 128, 256)
PAGE_BEATS = 64
NEAR_WORD_SAMPLES = 4
NEAR_STAGE_COUNT = 6


def computed_rows(plan, level, stage, subband):
    """Rows low_row to max_row that a level computes for one subband."""
    low = int(plan.low_row[level][stage][subband]) if level else 0
    return np.arange(low, int(plan.max_row[stage][subband]) + 1, dtype=np.int64)


def high_half_lags(plan, level, stage, subband):
    """Return {high-half row: largest dt_low it is read at} for one merge.

    Follows "Near history" in the Transform section of the Novara-SPS
    specification. At stage 1 the high half is a single channel whose one
    row serves every dt.
    """
    rows = computed_rows(plan, level, stage, subband)
    high = round_ratio(rows, int(plan.ratio[stage][subband]))
    low = rows - high
    if stage == 1:
        high = np.zeros_like(high)
    lags = {}
    for row, lag in zip(high.tolist(), low.tolist()):
        lags[row] = max(lags.get(row, 0), lag)
    return lags


def boxcar_level_beats(plan, level):
    """Beats of one level's boxcar block: tails and prefix ring.

    Follows "Boxcar area" in the External memory section of the Novara-SPS
    specification.
    """
    rows = plan.delay if level == 0 else plan.delay - plan.level_low_row(level)
    tails = -(-rows // TAIL_ENTRIES_PER_BEAT[level]) * TAIL_SLOTS[level]
    ring = -(-rows // RING_ENTRIES_PER_BEAT) * RING_SLOTS[level]
    return tails + ring


def lay_out(plan):
    """Place the near tails, the boxcar area and the far buffers of one beam.

    Follows "Near history" in the Transform section and "Boxcar area" and
    "Far history" in the External memory section of the Novara-SPS
    specification. Near merges take word offsets in entry order, each level
    in its own near history. Far buffers follow the boxcar area in entry
    order, levels 0, 1 and 2 of an entry together. A far buffer is
    2^(depth_log2 + L) items deep, the smallest power that exceeds the
    merge's largest item lag plus one at every level, and starts at a
    multiple of its depth in beats or of 64 beats, whichever is smaller. A
    level-2 beat holds two items, so a level-2 buffer is half as many beats
    deep as it holds items.
    """
    stages = plan.stages
    plan.base = [[np.zeros(plan.channels >> stage, dtype=np.int64) if stage else None
                  for stage in range(stages + 1)] for _ in range(3)]
    plan.depth_log2 = [np.zeros(plan.channels >> stage, dtype=np.int64) if stage else None
                       for stage in range(stages + 1)]

    # Near tails and pointers in entry order per level
    plan.near_words = [0, 0, 0]
    plan.near_visits = [0, 0, 0]
    for stage in range(1, min(stages, NEAR_STAGE_COUNT) + 1):
        for subband in range(plan.channels >> stage):
            for level in range(3):
                plan.base[level][stage][subband] = plan.near_words[level]
                lags = high_half_lags(plan, level, stage, subband)
                plan.near_words[level] += sum(-(-lag // NEAR_WORD_SAMPLES)
                                              for lag in lags.values())
                plan.near_visits[level] += len(lags)

    # Boxcar area from offset 0, then far buffers
    plan.boxcar_beats = [boxcar_level_beats(plan, level) for level in range(3)]
    offset = sum(plan.boxcar_beats)
    for stage in range(NEAR_STAGE_COUNT + 1, stages + 1):
        for subband in range(plan.channels >> stage):
            depth_log2 = 0
            for level in range(3):
                samples = 8 >> level
                largest = max(high_half_lags(plan, level, stage, subband).values())
                item_lag = -(-largest // samples)
                while (1 << (depth_log2 + level)) <= item_lag + 1:
                    depth_log2 += 1
            plan.depth_log2[stage][subband] = depth_log2
            high_max = int(plan.max_row[stage - 1][2 * subband])
            for level in range(3):
                high_low = int(plan.low_row[level][stage - 1][2 * subband]) if level else 0
                rows = high_max - high_low + 1
                groups = -(-rows // SAMPLE_ROWS_PER_BEAT[level])
                depth = (1 << (depth_log2 + level)) // SAMPLE_ITEMS_PER_BEAT[level]
                alignment = min(depth, PAGE_BEATS)
                offset = -(-offset // alignment) * alignment
                plan.base[level][stage][subband] = offset
                offset += groups * depth
    plan.region_beats = offset


def _child_rows(parent_rows, parent_ratio):
    """Map one parent row per subband to the rows it asks of its two halves."""
    high = round_ratio(parent_rows, parent_ratio)
    low = parent_rows - high
    children = np.empty(2 * len(parent_rows), dtype=np.int64)
    children[0::2] = high
    children[1::2] = low
    return children


def unroll_tracks(plan, rows=None):
    """Unroll the recursion into per-channel sample offsets, shape [rows, channels].

    Follows "Recursion" in the Transform section of the Novara-SPS
    specification: row dt of a subband reads row dt_low of its low half at t and row dt_high
    of its high half at t - dt_low. A channel's offset is the sum of the
    dt_low lags on its path.
    """
    stages = plan.stages
    if rows is None:
        rows = np.arange(plan.delay, dtype=np.int64)
    rows = np.asarray(rows, dtype=np.int64)
    current_rows = rows[:, None]
    offsets = np.zeros((len(rows), 1), dtype=np.int64)
    for stage in range(stages, 0, -1):
        ratio = np.asarray(plan.ratio[stage])[None, :]
        high = round_ratio(current_rows, ratio)
        low = current_rows - high
        next_rows = np.empty((len(rows), current_rows.shape[1] * 2), dtype=np.int64)
        next_offsets = np.empty_like(next_rows)
        next_rows[:, 0::2] = high
        next_rows[:, 1::2] = low
        next_offsets[:, 0::2] = offsets + low
        next_offsets[:, 1::2] = offsets
        current_rows, offsets = next_rows, next_offsets
    return offsets


def ideal_tracks(channels, delay, top_frequency, bottom_frequency):
    """Ideal f^-2 offsets of every channel's bottom edge, shape [delay, channels].

    Row dt sweeps dt samples from the top edge of the band to the bottom edge.
    """
    edges = channel_edges(channels, top_frequency, bottom_frequency)
    band = edges[-1] ** -2.0 - edges[0] ** -2.0
    fraction = (edges[-1] ** -2.0 - edges[1:] ** -2.0) / band
    return np.arange(delay, dtype=np.float64)[:, None] * fraction[None, :]


def pack_entry(ratio, max_row, low_row_level1, low_row_level2,
               base_level0=0, base_level1=0, base_level2=0, depth_log2=0):
    """Pack one plan_entry_t into a 128-bit integer.

    Follows "Plan table" in the Transform section of the Novara-SPS
    specification, ratio in the low bits. Every field is range-checked so a plan that does not fit fails here.
    """
    fields = (
        (ratio, RATIO_BITS),
        (max_row, ROW_FIELD_BITS),
        (low_row_level1, ROW_FIELD_BITS),
        (low_row_level2, ROW_FIELD_BITS),
        (base_level0, BASE_FIELD_BITS),
        (base_level1, BASE_FIELD_BITS),
        (base_level2, BASE_FIELD_BITS),
        (depth_log2, DEPTH_FIELD_BITS),
    )
    word = 0
    position = 0
    for value, width in fields:
        value = int(value)
        if not 0 <= value < (1 << width):
            raise ValueError(f"plan field {value} does not fit {width} bits")
        word |= value << position
        position += width
    return word


def pack_extent(tail_words, pointer_words):
    """Pack the extent entry of a plan: one beam's tail words and pointer words per level.

    Follows "Plan table" in the Transform section of the Novara-SPS specification, the tail
    words of level 0 in the low bits."""
    fields = [(words, EXTENT_TAIL_BITS) for words in tail_words]
    fields += [(words, EXTENT_POINTER_BITS) for words in pointer_words]
    word = 0
    position = 0
    for value, width in fields:
        value = int(value)
        if not 0 <= value < (1 << width):
            raise ValueError(f"plan extent {value} does not fit {width} bits")
        word |= value << position
        position += width
    return word


def plan_table(plan):
    """Return every entry that a plan bank holds for a plan: the merges, then the extent."""
    return plan_entries(plan) + [pack_extent(plan.near_words, plan.near_visits)]


def unpack_entry(word):
    """Split a 128-bit plan_entry_t into its fields (inverse of pack_entry)."""
    names = (
        ("ratio", RATIO_BITS),
        ("max_row", ROW_FIELD_BITS),
        ("low_row_level1", ROW_FIELD_BITS),
        ("low_row_level2", ROW_FIELD_BITS),
        ("base_level0", BASE_FIELD_BITS),
        ("base_level1", BASE_FIELD_BITS),
        ("base_level2", BASE_FIELD_BITS),
        ("depth_log2", DEPTH_FIELD_BITS),
    )
    fields = {}
    position = 0
    for name, width in names:
        fields[name] = (word >> position) & ((1 << width) - 1)
        position += width
    return fields


def entry_words(word):
    """Split a 128-bit entry into four 32-bit APB data words, low word first."""
    return [(word >> (32 * k)) & 0xFFFF_FFFF for k in range(4)]


def plan_entries(plan):
    """Return every packed entry of a plan in table order."""
    entries = [0] * (plan.channels - 1)
    for stage in range(1, plan.stages + 1):
        for subband in range(plan.channels >> stage):
            entries[entry_index(plan.channels, stage, subband)] = pack_entry(
                plan.ratio[stage][subband],
                plan.max_row[stage][subband],
                plan.low_row[1][stage][subband],
                plan.low_row[2][stage][subband],
                plan.base[0][stage][subband],
                plan.base[1][stage][subband],
                plan.base[2][stage][subband],
                plan.depth_log2[stage][subband],
            )
    return entries

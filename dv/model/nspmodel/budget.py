"""Memory and cycle budget estimate"""

from dataclasses import dataclass
from functools import lru_cache

import numpy as np

from .config import GRAIN_SAMPLES, NEAR_STAGES, WIDTHS
from .plan import compute_plan, round_ratio

BEAT_DATA_BITS = 448
PAGE_BEATS = 64
BURST_BEATS = 16
SAMPLE_BITS = 16
COUNT_BITS = 18
LEVELS = 3
NARROW_LIMIT = 32
CYCLES_PER_GRAIN = 75_000
CYCLES_PER_INTERVAL = 600_000
ALLOWANCE_BEATS = CYCLES_PER_GRAIN // 2
TAGS = 64
READ_LATENCY = 350
NEAR_LANES = 16
RSQRT_UNITS = 4
RSQRT_PER_ROW = (11, 13, 15)
PIPELINE_INTERVALS = 0.1
WINDOW_PACKETS = 16
GROUP_CHANNELS = 32
TOP_CHANNELS = 4096
TOP_DELAY = 4096
TOP_BAND = (1500.0, 1200.0)
FAR_STAGE_DRAIN = 12

# Cycles per beat of the candidate ring's fixed share of the memory port
RING_INTERVAL = 256

# Share of port time set aside for bubbles between the engines' requests
PORT_BUBBLES = 0.05

# Shares of the cycle budget that every unit and the memory port must stay under
UNIT_LIMIT = 0.75
PORT_LIMIT = 0.92

# Fixed cycles of one item in a unit, beside its rows. The near engine's figure is the intercept
# of its measured cycles per level-0 item at 64 and 1,024 channels. The far engine and the boxcar
# spend a cycle on each item's header beat, which the boxcar's row-sample count carries.
NEAR_ITEM_CYCLES = 78
HEADER_CYCLES = 1
ITEM_OVERHEAD = {"near": NEAR_ITEM_CYCLES, "far_items": HEADER_CYCLES, "boxcar": HEADER_CYCLES}

# Units whose cycles must stay under UNIT_LIMIT
UNITS = ("near", "far_items", "boxcar", "rsqrt")

# Read-ahead queues of the far engine at full size: rows, segments, read beats, load buffers
FAR_ROW_QUEUE_BITS = 512 * 59
FAR_SEGMENT_QUEUE_BITS = 128 * (70 + 18)
FAR_READ_QUEUE_BITS = 256 * 450
FAR_LOAD_BUFFER_BITS = 2 * 16 * 448
FAR_QUEUE_BITS = (FAR_ROW_QUEUE_BITS + FAR_SEGMENT_QUEUE_BITS + FAR_READ_QUEUE_BITS
                  + FAR_LOAD_BUFFER_BITS)

# Entry sizes of the boxcar, "Boxcar area" in the External memory section
PREFIX_SUM_BITS = 24
PREFIX_COUNT_BITS = 25
RECORD_BITS = PREFIX_SUM_BITS + PREFIX_COUNT_BITS + 32 + 24 + 8
RING_ENTRY_BITS = PREFIX_SUM_BITS + PREFIX_COUNT_BITS


@dataclass(frozen=True)
class FarShape:
    """One far history beat: rows by whole items, counts inside or in count beats of their own.

    With `interleave` above 1, the rings of that many neighbouring groups alternate slot by slot.
    A read of the groups is then one run where the beats that they need are adjacent, and one
    request per beat where they are not.
    """

    rows: int
    items: int = 1
    count_rows: int = 0
    interleave: int = 1

    @property
    def counts_inside(self):
        return self.count_rows == 0

    def fits(self, level):
        samples = (GRAIN_SAMPLES >> level) * self.items * self.rows * SAMPLE_BITS
        counts = self.rows * self.items * COUNT_BITS if self.counts_inside else 0
        return (samples + counts <= BEAT_DATA_BITS
                and self.count_rows * COUNT_BITS <= BEAT_DATA_BITS)

    def describe(self, level):
        samples = (GRAIN_SAMPLES >> level) * self.items
        text = f"{self.rows} rows by {samples} samples"
        if self.items > 1:
            text += f" ({self.items} items)"
        if self.interleave > 1:
            text += f", rings of {self.interleave} groups interleaved"
        if self.counts_inside:
            return text + ", counts inside"
        return text + f", count beats of {self.count_rows} rows"


# Far beats of the specification, with two items of a level-2 row to a beat from the pair buffer
FAR_SHAPES = (FarShape(3), FarShape(5), FarShape(4, 2))

# Far beats of one item each, without the pair buffer
UNPAIRED_SHAPES = (FarShape(3), FarShape(5), FarShape(8))

# Far beats of the specification with the level-0 rings of two groups interleaved, not built
INTERLEAVED_SHAPES = (FarShape(3, interleave=2), FarShape(5), FarShape(4, 2))

# Pair buffer of the full build: one SECDED word per stored level-2 row, two words per channel of
# the build's largest beam and channel product, shared equally by the configured beams
PAIR_CHECK_BITS = 8
FULL_BEAM_CHANNELS = 262_144
PAIR_WORDS = 2 * FULL_BEAM_CHANNELS


@dataclass(frozen=True)
class Mode:
    """One run-time mode: beams, channels and base sweep D."""

    beams: int
    channels: int
    delay: int

    @property
    def cycles_per_grain(self):
        """Cycles of one beam and grain period."""
        return GRAIN_SAMPLES * CYCLES_PER_INTERVAL // self.beams

    @property
    def allowance(self):
        return self.cycles_per_grain // 2

    def describe(self):
        return f"{self.beams} x {self.channels:,}, D = {self.delay:,}"


MODES = (Mode(64, 4096, 4096), Mode(256, 1024, 1024), Mode(16, 16384, 4096))


def item_samples(level):
    return GRAIN_SAMPLES >> level


def boxcar_row_cycles(level):
    """Cycles of one boxcar row, max(n_s, ceil((10 + 2L) / 4)) on the shared root units."""
    return max(item_samples(level), -(-(10 + 2 * level) // RSQRT_UNITS))


def tail_lags(level):
    """Tail items read per item: x(t - w) of the narrow widths, lag 1 from the record."""
    samples = item_samples(level)
    lags = {max(1, width // samples) for width in WIDTHS if width <= NARROW_LIMIT}
    return sorted(lag for lag in lags if lag > 1)


def ring_lags(level):
    """Prefix entries read per item: narrow lags of 4 items or more and the wide widths."""
    samples = item_samples(level)
    narrow = {width // samples for width in WIDTHS if samples <= width <= NARROW_LIMIT}
    wide = {width // samples for width in WIDTHS if width > NARROW_LIMIT}
    return sorted({lag for lag in narrow if lag >= 4} | wide)


def tail_entry_bits(level):
    return item_samples(level) * SAMPLE_BITS + COUNT_BITS


def record_bits(level):
    """On-chip state record, with the previous item."""
    return RECORD_BITS + tail_entry_bits(level)


def per_beat(bits):
    return BEAT_DATA_BITS // bits


def ceil_div(value, divisor):
    return -(-value // divisor)


def power_above(value):
    """Smallest power of two strictly above value."""
    result = 1
    while result <= value:
        result *= 2
    return result


@lru_cache(maxsize=None)
def run_requests(length, block):
    """Mean read requests for a run of beats over every start within an aligned block.

    A request stays inside its 4 KB page and its buffer's wrap, so a run is cut
    at multiples of the block and each piece into bursts of 16 beats.
    """
    if length == 0:
        return 0.0
    total = 0
    for start in range(block):
        position = start
        end = start + length
        while position < end:
            piece_end = min(end, (position // block + 1) * block)
            total += ceil_div(piece_end - position, BURST_BEATS)
            position = piece_end
    return total / block


def searched_rows(plan, level):
    return plan.delay - (plan.level_low_row(level) if level else 0)


def computed_rows(plan, level, stage, subband):
    low = int(plan.low_row[level][stage][subband]) if level else 0
    return np.arange(low, int(plan.max_row[stage][subband]) + 1, dtype=np.int64)


def far_depth(largest_lag, items):
    """Slots in beats of a far buffer: a power of two above the beats a read spans plus one."""
    return power_above(ceil_div(largest_lag, items) + 1)


def _beats_touched(low_lag, high_lag, phase, items):
    """Stored beats of items g - high_lag to g - low_lag, g at a phase within its beat.

    The beat holding the current item is never read: its earlier items come
    from the pair buffer and the current item from the stage buffer.
    """
    beats = {(phase - lag) // items for lag in range(max(low_lag, 1), high_lag + 1)}
    beats.discard(0)
    return len(beats)


def far_traffic(plan, level, shape):
    """Far history traffic of one item at one level.

    Every group of stored high-half rows reads, as one run of consecutive
    slots, every stored item that its output rows' windows and counts touch.
    Returns beats read and written, read requests, rows computed, rows stored,
    external beats and the pair buffer bits of one beam.
    """
    samples = item_samples(level)
    traffic = dict(read=0.0, write=0.0, requests=0.0, group_reads=0.0, write_requests=0.0,
                   rows=0, stored=0, external=0, pair_bits=0, pair_words=0)
    for stage in range(NEAR_STAGES + 1, plan.stages + 1):
        for subband in range(plan.channels >> stage):
            rows = computed_rows(plan, level, stage, subband)
            high = round_ratio(rows, int(plan.ratio[stage][subband]))
            lag = rows - high
            high_low = int(plan.low_row[level][stage - 1][2 * subband]) if level else 0
            stored = int(plan.max_row[stage - 1][2 * subband]) - high_low + 1
            first = lag // samples
            last = -(-lag // samples)
            traffic["rows"] += len(rows)
            traffic["stored"] += stored
            traffic["pair_bits"] += stored * (shape.items - 1) * tail_entry_bits(level)

            # Sample beats, counts inside when they fit
            groups = ceil_div(stored, shape.rows)
            if shape.items > 1:
                traffic["pair_words"] += groups
            depth = far_depth(int(last.max()), shape.items)
            if plan.depth_log2 is not None:
                depth = max(1, (1 << (int(plan.depth_log2[stage][subband]) + level))
                            // shape.items)
            _add_reads(traffic, (high - high_low) // shape.rows, first, last, groups, depth,
                       shape.items, shape.interleave)
            traffic["write"] += groups / shape.items
            traffic["write_requests"] += groups / shape.items
            traffic["external"] += groups * depth

            # Count beats of their own
            if not shape.counts_inside:
                count_groups = ceil_div(stored, shape.count_rows)
                count_depth = far_depth(int(last.max()), 1)
                _add_reads(traffic, (high - high_low) // shape.count_rows, first, last,
                           count_groups, count_depth, 1)
                traffic["write"] += count_groups
                traffic["write_requests"] += count_groups
                traffic["external"] += count_groups * count_depth
    return traffic


def _add_reads(traffic, group, first, last, groups, depth, items, interleave=1):
    """Add the reads of every group of one merge, averaged over the item's phase in its beat."""
    block = min(depth * interleave, PAGE_BEATS)
    for start in range(0, groups, interleave):
        lags = []
        for offset in range(interleave):
            members = group == start + offset
            if members.any():
                lags.append((offset, int(first[members].min()), int(last[members].max())))
        if not lags:
            continue
        for phase in range(items):
            if interleave == 1:
                beats = _beats_touched(lags[0][1], lags[0][2], phase, items)
                requests = run_requests(beats, block)
            else:
                beats, requests = _interleaved_reads(lags, phase, items, interleave, block)
            traffic["read"] += beats / items
            traffic["requests"] += requests / items
            traffic["group_reads"] += (beats > 0) / items


def _interleaved_reads(lags, phase, items, interleave, block):
    """Beats and requests of interleaved groups: one run where their beats are adjacent, one
    request per beat where they are not."""
    addresses = []
    for offset, low_lag, high_lag in lags:
        beats = {(phase - lag) // items for lag in range(max(low_lag, 1), high_lag + 1)}
        beats.discard(0)
        addresses += [interleave * beat + offset for beat in beats]
    if not addresses:
        return 0, 0.0
    if max(addresses) - min(addresses) + 1 == len(addresses):
        return len(addresses), run_requests(len(addresses), block)
    return len(addresses), float(len(addresses))


def boxcar_traffic(plan, level):
    """Boxcar traffic of one item at one level, per part of the boxcar area."""
    rows = searched_rows(plan, level)
    tail_beats = ceil_div(rows, per_beat(tail_entry_bits(level)))
    ring_beats = ceil_div(rows, per_beat(RING_ENTRY_BITS))
    parts = {}
    for name, beats, lags in (("tails", tail_beats, tail_lags(level)),
                              ("ring", ring_beats, ring_lags(level))):
        parts[name] = dict(read=beats * len(lags), write=beats,
                           requests=len(lags) * run_requests(beats, PAGE_BEATS),
                           write_requests=run_requests(beats, PAGE_BEATS), slot_beats=beats)
    return parts


def boxcar_depths(level):
    """Slots of the tails and the ring: twice the largest tail lag, a power above the ring's."""
    return 2 * max(tail_lags(level)), power_above(max(ring_lags(level)))


def stage_rows(plan, level, stage):
    return sum(len(computed_rows(plan, level, stage, subband))
               for subband in range(plan.channels >> stage))


def near_rows(plan, level):
    total = 0
    for stage in range(1, min(plan.stages, NEAR_STAGES) + 1):
        for subband in range(plan.channels >> stage):
            total += len(computed_rows(plan, level, stage, subband))
    return total


@dataclass
class Estimate:
    """Every figure of the Budgets section for one plan."""

    plan: object
    mode: Mode
    far: list
    boxcar: list
    near: list
    searched: list
    far_input: list
    far_final: list

    @property
    def level_beats(self):
        return [self.far[level]["read"] + self.far[level]["write"]
                + sum(part["read"] + part["write"] for part in self.boxcar[level].values())
                for level in range(LEVELS)]

    @property
    def search_beats(self):
        return sum(self.level_beats)

    @property
    def ring_writes(self):
        """Descriptor writes of a full candidate queue, one beat in every RING_INTERVAL cycles.

        The arbiter spaces the ring's grants by its share, so a candidate burst takes no more
        than the share, however short the search clients' requests are.
        """
        return self.mode.cycles_per_grain / RING_INTERVAL

    @property
    def total_beats(self):
        return self.search_beats + self.ring_writes

    @property
    def read_requests(self):
        return sum(self.far[level]["requests"]
                   + sum(part["requests"] for part in self.boxcar[level].values())
                   for level in range(LEVELS))

    @property
    def read_beats(self):
        return sum(self.far[level]["read"]
                   + sum(part["read"] for part in self.boxcar[level].values())
                   for level in range(LEVELS))

    def unit_cycles(self):
        """Cycles per beam and grain period of each unit at its specified rate."""
        near = sum(self.near[level] * item_samples(level) for level in range(LEVELS))
        return {
            "near": near / NEAR_LANES,
            "far": sum(self.far[level]["rows"] for level in range(LEVELS)),
            "far_items": sum(self.far_item_cycles(level) for level in range(LEVELS)),
            "boxcar": sum(self.searched[level] * boxcar_row_cycles(level)
                          for level in range(LEVELS)),
            "rsqrt": sum(self.searched[level] * RSQRT_PER_ROW[level]
                         for level in range(LEVELS)) / RSQRT_UNITS,
            "memory": self.port_cycles(self.total_beats),
        }

    def unit_cycles_with_items(self):
        """Unit cycles with every unit's fixed cycles of the period's three items."""
        cycles = self.unit_cycles()
        for unit, fixed in ITEM_OVERHEAD.items():
            cycles[unit] += LEVELS * fixed
        return cycles

    @staticmethod
    def port_cycles(beats):
        """Cycles that the port takes for some beats, at one beat every two cycles and with
        PORT_BUBBLES of its time lost to bubbles."""
        return 2 * beats / (1 - PORT_BUBBLES)

    def far_item_cycles(self, level):
        """Far engine cycles of one item in beam-major order, its merges at one row a cycle.

        An item's input goes into the stage buffer that the item before it leaves free during
        its final stage, so only the input rows beyond that stage's rows add cycles. History
        reads go out ahead of the rows, and each stage after the first waits for its pipeline
        to drain.
        """
        stages = self.plan.stages - NEAR_STAGES
        previous = (level - 1) % LEVELS
        uncovered = max(0, self.far_input[level] - self.far_final[previous])
        return uncovered + self.far[level]["rows"] + (stages - 1) * FAR_STAGE_DRAIN

    def item_cycles(self, level):
        """Cycles of one item at the slowest of its units."""
        far = self.far[level]
        boxcar = sum(part["read"] + part["write"] for part in self.boxcar[level].values())
        rows = self.searched[level]
        return max(self.far_item_cycles(level) + HEADER_CYCLES,
                   rows * boxcar_row_cycles(level) + HEADER_CYCLES,
                   rows * RSQRT_PER_ROW[level] / RSQRT_UNITS,
                   self.port_cycles(far["read"] + far["write"] + boxcar))

    def latency(self, beams=None):
        """Worst trigger latency per level in input intervals, as rows of parts."""
        beams = self.mode.beams if beams is None else beams
        per_beam = max(self.unit_cycles_with_items().values())
        earlier = (beams - 1) * per_beam / CYCLES_PER_INTERVAL
        rows = []
        own = 0.0

        # Deliver by the input schedule, one interval plus the reorder window's slots
        delivery = 1 + WINDOW_PACKETS / (beams * self.plan.channels // GROUP_CHANNELS)
        for level in range(LEVELS):
            wait = GRAIN_SAMPLES - (1 << level)
            own += self.item_cycles(level) / CYCLES_PER_INTERVAL
            total = wait + delivery + earlier + own + PIPELINE_INTERVALS
            rows.append(dict(level=level, grain=wait, delivery=delivery, earlier=earlier,
                             own=own, pipeline=PIPELINE_INTERVALS, total=total))
        return per_beam, rows

    def pair_buffer_bits(self, beams):
        return beams * sum(self.far[level]["pair_bits"] for level in range(LEVELS))

    def pair_buffer_words(self):
        """Pair buffer words of every configured beam, one group of stored rows a word."""
        return self.mode.beams * sum(self.far[level]["pair_words"] for level in range(LEVELS))

    def record_bits(self, beams):
        return beams * sum(self.searched[level] * record_bits(level) for level in range(LEVELS))


def estimate(plan, shapes=FAR_SHAPES, mode=None):
    """Count every memory beat, read request and unit cycle of one beam and grain period."""
    return Estimate(
        plan=plan,
        mode=mode or MODES[0],
        far=[far_traffic(plan, level, shapes[level]) for level in range(LEVELS)],
        boxcar=[boxcar_traffic(plan, level) for level in range(LEVELS)],
        near=[near_rows(plan, level) for level in range(LEVELS)],
        searched=[searched_rows(plan, level) for level in range(LEVELS)],
        far_input=[stage_rows(plan, level, NEAR_STAGES) for level in range(LEVELS)],
        far_final=[stage_rows(plan, level, plan.stages) for level in range(LEVELS)],
    )


def top_plan():
    """The top-size plan for the default band of the model's configuration."""
    return compute_plan(TOP_CHANNELS, TOP_DELAY, *TOP_BAND)


def mode_plan(mode):
    return compute_plan(mode.channels, mode.delay, *TOP_BAND)


# Near history of the full build per level: tail words (with their count words) and pointer
# words in whole rows of 2,048-word macros across 8 tail banks and 2 pointer banks, as in
# nsp_fdmt_near_pkg, and the stored bits of each with its check bits
NEAR_LEVEL_WORDS = tuple(rows * 8 * 2048 for rows in (102, 79, 79))
NEAR_LEVEL_SLOTS = tuple(rows * 2 * 2048 for rows in (227, 145, 145))
NEAR_TAIL_WORD_BITS = 72 + 26
NEAR_POINTER_WORD_BITS = 47
NEAR_STAGE_BUFFER_BITS = 8 * 2080 * 146

# RAM arrays on macros in the full build outside the near engine, as (width, depth, count) with
# check bits, from the RAM wrappers that each unit instantiates
UNIT_RAMS = {
    "nsp_ingest": [(72, 1024, 8), (32, 4096, 1)],
    "nsp_rfi": [(72, 8192, 32), (360, 16384, 2), (64, 256, 1)],
    "nsp_ladder": [(432, 2048, 1), (504, 1024, 1), (72, 132096, 9)],
    "nsp_fdmt_far": [(72, 4352, 8), (26, 4352, 4), (59, 512, 1), (70, 128, 1), (450, 256, 1),
                     (2 * 16 + 18 + PAIR_CHECK_BITS, PAIR_WORDS, 1), (72, 4096, 4), (26, 4096, 2)],
    "nsp_boxcar": [(254, 256, 1), (449, 64, 4), (449, 32, 6), (1866, 8, 1), (68, 262144, 5),
                   (67, 131072, 4), (59, 131072, 4), (578, 32, 2), (117, 48, 1), (32, 256, 2)],
    "nsp_cluster": [(72, 4096, 4)],
    "nsp_cand": [(37, 256, 1), (32, 256, 3)],
    "nsp_mem": [(514, 1024, 1), (515, 8, 3)],
    "nsp_ctrl": [(32, 256, 1), (72, 16384, 4), (72, 512, 3), (80, 256, 1), (144, 8210, 1),
                 (72, 8210, 1), (113, 64, 1)],
}


# On-chip SRAM that the plan allows the full build at P = 32, in Mbit
SRAM_LIMIT = 905.0


def near_history_need(plan, level):
    """Tail words and pointer words of one beam and level for a plan (W_L and V_L)."""
    return plan.near_words[level], plan.near_visits[level]


def near_history_bits(words=NEAR_LEVEL_WORDS, slots=NEAR_LEVEL_SLOTS):
    """Stored bits of the near history RAMs, per level."""
    return [words[level] * NEAR_TAIL_WORD_BITS + slots[level] * NEAR_POINTER_WORD_BITS
            for level in range(LEVELS)]


def unit_sram_bits():
    """Stored bits of every unit's RAMs on macros in the full build, check bits included."""
    bits = {unit: sum(width * depth * count for width, depth, count in rams)
            for unit, rams in UNIT_RAMS.items()}
    bits["nsp_fdmt_near"] = sum(near_history_bits()) + NEAR_STAGE_BUFFER_BITS
    return bits


def near_history_table(plan, beams):
    """Rows of the near history per level: the plan's need for every beam against the build."""
    rows = []
    for level in range(LEVELS):
        words, visits = near_history_need(plan, level)
        rows.append([level, number(words * beams), number(NEAR_LEVEL_WORDS[level]),
                     share(words * beams, NEAR_LEVEL_WORDS[level]), number(visits * beams),
                     number(NEAR_LEVEL_SLOTS[level]), share(visits * beams, NEAR_LEVEL_SLOTS[level]),
                     f"{near_history_bits()[level] / 1e6:.1f}"])
    return rows


def list_table(title, header, rows, widths=None):
    """Format one reStructuredText list table."""
    lines = [f".. list-table:: {title}", "   :header-rows: 1"]
    if widths:
        lines.append("   :widths: " + " ".join(str(width) for width in widths))
    lines.append("")
    for row in [header] + rows:
        for index, cell in enumerate(row):
            lines.append((("   * - " if index == 0 else "     - ") + str(cell)).rstrip())
    return "\n".join(lines) + "\n"


def number(value):
    return f"{round(value):,}"


def share(value, whole):
    return f"{100 * value / whole:.0f}%"


def report_mode(result, alternatives=None, interleaved=None):
    """Return the tables of one mode as reStructuredText, with the as-built far beats beside."""
    plan = result.plan
    mode = result.mode
    name = mode.describe()
    budget = mode.cycles_per_grain
    tables = []

    # Work per level
    rows = []
    for level in range(LEVELS):
        rows.append([level, number(result.near[level]), number(result.far[level]["rows"]),
                     number(result.searched[level]),
                     number(result.searched[level] * item_samples(level))])
    tables.append(list_table(f"Rows and samples, {name}", ["Level", "Near rows (stages 1 to 6)",
                             f"Far rows (stages 7 to {plan.stages})", "Searched rows",
                             "Row-samples searched"], rows))

    # Cycles per unit, with the fixed cycles of three items
    cycles = result.unit_cycles_with_items()
    names = (("near", "Near adds on 16 lanes"),
             ("far_items", "Far engine items back to back"),
             ("boxcar", "Boxcar rows, max(n_s, ceil((10 + 2L) / 4)) cycles each"),
             ("rsqrt", "Boxcar reciprocal square roots on four units"),
             ("memory", "Memory port, beats and bubbles"))
    rows = [[label, number(cycles[key]), share(cycles[key], budget)] for key, label in names]
    tables.append(list_table(f"Cycles per beam and grain period, {name} (budget {budget:,})",
                             ["Work", "Cycles", "Share"], rows, (60, 20, 20)))

    # Memory beats per client and level
    clients = (
        ("Far reads", lambda level: result.far[level]["read"]),
        ("Far writes", lambda level: result.far[level]["write"]),
        ("Boxcar tail reads", lambda level: result.boxcar[level]["tails"]["read"]),
        ("Boxcar tail writes", lambda level: result.boxcar[level]["tails"]["write"]),
        ("Boxcar ring reads", lambda level: result.boxcar[level]["ring"]["read"]),
        ("Boxcar ring writes", lambda level: result.boxcar[level]["ring"]["write"]),
    )
    rows = []
    for label, value in clients:
        per_level = [value(level) for level in range(LEVELS)]
        rows.append([label] + [number(item) for item in per_level] + [number(sum(per_level))])
    rows.append(["Search clients"] + [number(item) for item in result.level_beats]
                + [number(result.search_beats)])
    rows.append(["Candidate ring writes, queue full", "", "", "", number(result.ring_writes)])
    rows.append(["All", "", "", "", number(result.total_beats)])
    rows.append(["Share of the allowance", "", "", "",
                 f"{100 * result.total_beats / mode.allowance:.1f}%"])
    if alternatives is not None:
        built = alternatives.search_beats
        rows.append(["Search clients without the pair buffer", "", "", "", number(built)])
    tables.append(list_table(f"Memory beats, {name} (allowance {mode.allowance:,})",
                             ["Client", "Level 0", "Level 1", "Level 2", "Total"], rows,
                             (32, 17, 17, 17, 17)))

    # Read requests
    sustainable = budget * TAGS / READ_LATENCY
    far_requests = sum(result.far[level]["requests"] for level in range(LEVELS))
    boxcar_requests = result.read_requests - far_requests
    group_reads = sum(result.far[level]["group_reads"] for level in range(LEVELS))
    rows = [["Far read requests", number(far_requests)],
            ["Far row groups read, the fewest far requests of this layout", number(group_reads)],
            ["Boxcar read requests", number(boxcar_requests)],
            ["All read requests", number(result.read_requests)],
            ["Average read burst", f"{result.read_beats / result.read_requests:.1f} beats"],
            [f"Sustainable with {TAGS} tags at about {READ_LATENCY} cycles",
             number(sustainable)],
            ["Share of the tag pool", share(result.read_requests, sustainable)],
            ["Share of the tag pool with one request per far group",
             share(group_reads + boxcar_requests, sustainable)]]
    if interleaved is not None:
        rows.append(["Share of the tag pool with the level-0 rings of two groups interleaved",
                     share(interleaved.read_requests, sustainable)])
    tables.append(list_table(f"Read requests per beam and grain period, {name}",
                             ["Item", "Figure"], rows, (70, 30)))

    # Trigger latency
    _, parts = result.latency()
    rows = []
    for part in parts:
        rows.append([part["level"], part["grain"], f"{part['delivery']:.3f}",
                     f"{part['earlier']:.2f}",
                     f"{part['own']:.2f}", f"{part['pipeline']:.1f}", f"{part['total']:.2f}"])
    tables.append(list_table(f"Worst-case trigger latency in input intervals, {name} (target 16)",
                             ["Level", "Grain", "Delivery", f"{mode.beams - 1} earlier beams",
                              "Own items", "Pipeline", "Total"], rows))
    return tables


def shape_table(plan, beams):
    """Far beat shapes at every level of the top-size plan."""
    rows = []
    for level, shape in ((0, FAR_SHAPES[0]), (0, FarShape(3, interleave=2)),
                         (1, FarShape(6, 1, 24)), (1, FAR_SHAPES[1]),
                         (2, FarShape(12, 1, 24)), (2, FarShape(6, 2, 24)),
                         (2, UNPAIRED_SHAPES[2]), (2, FAR_SHAPES[2]),
                         (2, FarShape(4, 2, interleave=2))):
        traffic = far_traffic(plan, level, shape)
        chosen = "yes" if shape == FAR_SHAPES[level] else "no"
        pair = f"{traffic['pair_bits'] * beams / 1e6:.1f} Mbit" if traffic["pair_bits"] else "none"
        rows.append([level, shape.describe(level), number(traffic["read"]),
                     number(traffic["write"]), number(traffic["requests"]), pair, chosen])
    return list_table("Far beat shapes per item", ["Level", "Beat", "Reads", "Writes",
                      "Read requests", "Pair buffer before check bits", "Chosen"], rows)


def storage_table(result):
    """Storage of the layouts of the top-size mode."""
    beams = result.mode.beams
    far_external = sum(result.far[level]["external"] for level in range(LEVELS))
    boxcar_external = 0
    for level in range(LEVELS):
        tail_depth, ring_depth = boxcar_depths(level)
        parts_of = result.boxcar[level]
        boxcar_external += (parts_of["tails"]["slot_beats"] * tail_depth
                            + parts_of["ring"]["slot_beats"] * ring_depth)
    rows = [["Boxcar state records, on chip",
             f"{result.record_bits(beams) / 1e6:.1f} Mbit before check bits"],
            ["Far read-ahead queues and load buffers, on chip",
             f"{FAR_QUEUE_BITS / 1e6:.2f} Mbit"],
            ["Far history, external, per beam", f"{far_external * 64 / 2**20:.1f} MB"],
            ["Boxcar tails and ring, external, per beam",
             f"{boxcar_external * 64 / 2**20:.1f} MB"]]
    return list_table("Storage of the layouts at full size", ["Store", "Size"], rows, (70, 30))


def pair_buffer_table(results):
    """Stored level-2 rows of one beam in every mode against the beam's share of the words."""
    rows = []
    for result in results:
        stored = result.far[2]["stored"]
        share_words = PAIR_WORDS // result.mode.beams
        rows.append([result.mode.describe(), number(stored), number(share_words),
                     share(stored, share_words)])
    return list_table("Pair buffer words per beam, full build", ["Mode", "Stored level-2 rows",
                      "Words of a beam", "Used"], rows)


def sram_tables(results):
    """On-chip SRAM per unit of the full build and the total with the plan's new buffers."""
    tables = []
    plan = results[0].plan
    rows = near_history_table(plan, results[0].mode.beams)
    tables.append(list_table(f"Near history per level, {results[0].mode.beams} beams, full build",
                             ["Level", "Tail words needed", "Tail words built", "Used",
                              "Pointer words needed", "Pointer words built", "Used",
                              "Mbit"], rows))
    bits = unit_sram_bits()
    rows = [[unit, f"{bits[unit] / 1e6:.2f}"] for unit in sorted(bits, key=bits.get, reverse=True)]
    today = sum(bits.values()) / 1e6
    rows.append(["All units", f"{today:.2f}"])
    tables.append(list_table("On-chip SRAM per unit, full build", ["Unit", "Mbit with check bits"],
                             rows, (60, 40)))

    tables.append(pair_buffer_table(results))
    rows = [["All units, with the grain, pair and item buffers and the lagged noise state",
             f"{today:.2f}"],
            ["Limit of the plan at P = 32", f"{SRAM_LIMIT:.2f}"]]
    tables.append(list_table("On-chip SRAM against the plan's limit, full build",
                             ["Store", "Mbit with check bits"], rows, (60, 40)))
    return tables


def main():
    import sys

    def progress(text):
        print(f"budget: {text}", file=sys.stderr, flush=True)

    results = []
    for mode in MODES:
        progress(f"computing the plan of {mode.describe()} and counting every far merge and "
                 "boxcar part")
        plan = mode_plan(mode)
        result = estimate(plan, FAR_SHAPES, mode)
        built = estimate(plan, UNPAIRED_SHAPES, mode)
        interleaved = estimate(plan, INTERLEAVED_SHAPES, mode)
        results.append(result)
        for table in report_mode(result, built, interleaved):
            print(table)
        cycles = result.unit_cycles_with_items()
        over = [unit for unit in UNITS if cycles[unit] > UNIT_LIMIT * mode.cycles_per_grain]
        port = result.total_beats / mode.allowance
        progress(f"{mode.describe()}: {result.search_beats:,.0f} search beats and "
                 f"{result.ring_writes:,.0f} ring writes per beam and grain period, port at "
                 f"{100 * port:.1f}% of the allowance, units over {100 * UNIT_LIMIT:.0f}%: "
                 f"{', '.join(over) or 'none'}")
    progress("comparing far beat shapes at the top size")
    print(shape_table(results[0].plan, results[0].mode.beams))
    print(storage_table(results[0]))
    progress("sizing the near history and the on-chip SRAM of the full build")
    for table in sram_tables(results):
        print(table)


if __name__ == "__main__":
    main()

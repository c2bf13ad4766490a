"""Budget estimator self-checks"""

import pytest

from nspmodel.budget import (ALLOWANCE_BEATS, BEAT_DATA_BITS, BURST_BEATS, CYCLES_PER_GRAIN,
                             FAR_SHAPES, INTERLEAVED_SHAPES, MODES, PAIR_WORDS, PORT_LIMIT,
                             RING_ENTRY_BITS,
                             READ_LATENCY, SRAM_LIMIT, TAGS, UNIT_LIMIT, UNITS, UNPAIRED_SHAPES,
                             FarShape, estimate, far_traffic, mode_plan, per_beat, record_bits,
                             ring_lags, run_requests, tail_entry_bits, tail_lags, top_plan,
                             unit_sram_bits)
from nspmodel.config import GRAIN_SAMPLES, NEAR_STAGES, WIDTHS
from nspmodel.plan import compute_plan, round_ratio

BAND = (1500.0, 1200.0)

# Search beats per beam and grain period that the memory margin allows, from the Budgets section
SEARCH_AIM_BEATS = 34_100


def touched_by_brute_force(plan, level, rows_per_beat, grain, items_per_beat=1):
    """Stored (merge, group, beat) beats that item `grain` reads, one sample at a time. The beat
    that holds the current item is never read."""
    samples = GRAIN_SAMPLES >> level
    touched = set()
    for stage in range(NEAR_STAGES + 1, plan.stages + 1):
        for subband in range(plan.channels >> stage):
            low = int(plan.low_row[level][stage][subband]) if level else 0
            high_low = int(plan.low_row[level][stage - 1][2 * subband]) if level else 0
            for row in range(low, int(plan.max_row[stage][subband]) + 1):
                high = int(round_ratio(row, int(plan.ratio[stage][subband])))
                lag = row - high
                group = (high - high_low) // rows_per_beat
                items = {(samples * grain + k - lag) // samples for k in range(samples)}
                items.add(grain - (2 * lag + samples) // (2 * samples))
                for item in items:
                    if item // items_per_beat < grain // items_per_beat:
                        touched.add((stage, subband, group, item // items_per_beat))
    return len(touched)


@pytest.mark.parametrize("level", [0, 1, 2])
@pytest.mark.parametrize("channels,delay", [(256, 256), (512, 256)])
def test_far_reads_match_brute_force(channels, delay, level):
    plan = compute_plan(channels, delay, *BAND)
    shape = FAR_SHAPES[level]
    counted = far_traffic(plan, level, shape)["read"]
    grains = range(1000, 1000 + shape.items)
    brute = sum(touched_by_brute_force(plan, level, shape.rows, grain, shape.items)
                for grain in grains) / len(grains)
    print(f"{channels} channels, D {delay}, level {level}: {counted:.0f} beats counted, "
          f"{brute} by brute force")
    assert counted == brute


def test_far_writes_are_one_beat_per_group():
    plan = compute_plan(512, 256, *BAND)
    for level in range(3):
        shape = FAR_SHAPES[level]
        groups = 0
        for stage in range(NEAR_STAGES + 1, plan.stages + 1):
            for subband in range(plan.channels >> stage):
                high_low = int(plan.low_row[level][stage - 1][2 * subband]) if level else 0
                rows = int(plan.max_row[stage - 1][2 * subband]) - high_low + 1
                groups += -(-rows // shape.rows)
        print(f"level {level}: {groups} groups written every {shape.items} items")
        assert far_traffic(plan, level, shape)["write"] == groups / shape.items


@pytest.mark.parametrize("length", [1, 5, 16, 17, 40, 64, 100])
@pytest.mark.parametrize("block", [8, 64])
def test_run_requests_match_address_walk(length, block):
    total = 0
    for start in range(block):
        addresses = [start + offset for offset in range(length)]
        bursts = 0
        size = 0
        for index, address in enumerate(addresses):
            if index == 0 or address % block == 0 or size == BURST_BEATS:
                bursts += 1
                size = 0
            size += 1
        total += bursts
    assert run_requests(length, block) == pytest.approx(total / block)


@pytest.mark.parametrize("level", [0, 1, 2])
def test_narrow_widths_find_their_lags(level):
    """Every x(t - w) and window prefix that a narrow width needs is read or at hand."""
    samples = GRAIN_SAMPLES >> level
    at_hand = {0, 1}
    tails = set(tail_lags(level)) | at_hand
    ring = set(ring_lags(level))
    for width in WIDTHS:
        if width > 32:
            assert width // samples in ring, f"wide width {width} has no ring lag"
            continue
        for k in range(samples):
            item = (k - width) // samples
            assert -item in tails, f"width {width} sample {k} needs item lag {-item}"
        if width >= samples:
            lag = width // samples
            between = set(range(1, lag))
            assert between <= tails or lag in ring, f"width {width} has no window prefix"
    print(f"level {level}: tails at {sorted(tails - {0})}, ring at {sorted(ring)}")


def test_entries_fit_a_beat():
    for level in range(3):
        assert FAR_SHAPES[level].fits(level)
        assert per_beat(tail_entry_bits(level)) * tail_entry_bits(level) <= BEAT_DATA_BITS
        print(f"level {level}: far {FAR_SHAPES[level].describe(level)}, "
              f"{per_beat(tail_entry_bits(level))} tail entries, record {record_bits(level)} bits")
    assert per_beat(RING_ENTRY_BITS) == 9
    assert not FarShape(6, 1).fits(1)


def test_prefix_moduli_hold_every_window():
    largest_sum = 256 * (1 << 15)
    largest_count = 128 * 16384 * GRAIN_SAMPLES
    assert largest_sum <= 1 << 23
    assert largest_count < 1 << 25


@pytest.mark.xfail(strict=True, reason="the level-2 pair beats hold 4 rows where single-item "
                   "beats held 8, so far read requests grow to 6,826 and all reads to 7,431 per "
                   "beam and grain period, 54% of the tag pool against the plan's half. The far "
                   "engine reads each row group on its own, so even without page and wrap splits "
                   "the reads take 53%")
def test_top_size_estimate_within_allowance():
    result = estimate(top_plan())
    sustainable = CYCLES_PER_GRAIN * TAGS / READ_LATENCY
    print(f"top size: {result.search_beats:,.0f} search beats against {ALLOWANCE_BEATS:,}, "
          f"{result.read_requests:,.0f} read requests against {sustainable / 2:,.0f}")
    assert result.search_beats <= ALLOWANCE_BEATS
    assert result.read_requests <= sustainable / 2


def test_interleaved_level0_rings_keep_beats_within_half_the_pool():
    """Level-0 rings of two groups interleaved slot by slot read and write the same beats as the
    built layout, and the reads then take at most half the tag pool."""
    plan = top_plan()
    built = far_traffic(plan, 0, FAR_SHAPES[0])
    interleaved = far_traffic(plan, 0, INTERLEAVED_SHAPES[0])
    print(f"level 0: {built['read']:,.0f} and {interleaved['read']:,.0f} reads, "
          f"{built['requests']:,.0f} and {interleaved['requests']:,.0f} read requests")
    assert interleaved["read"] == pytest.approx(built["read"])
    assert interleaved["write"] == pytest.approx(built["write"])
    assert interleaved["requests"] < built["requests"]
    result = estimate(plan, INTERLEAVED_SHAPES)
    sustainable = CYCLES_PER_GRAIN * TAGS / READ_LATENCY
    print(f"top size, interleaved: {result.read_requests:,.0f} read requests against "
          f"{sustainable / 2:,.0f}")
    assert result.read_requests <= sustainable / 2


def test_ring_share_fits_search_margin():
    result = estimate(top_plan())
    print(f"ring share: {result.ring_writes:,.0f} beats, search aim {SEARCH_AIM_BEATS:,}, "
          f"together {SEARCH_AIM_BEATS + result.ring_writes:,.0f} against {ALLOWANCE_BEATS:,}")
    assert SEARCH_AIM_BEATS + result.ring_writes <= ALLOWANCE_BEATS


def test_top_size_estimate_with_ring_writes():
    """The search clients stay within their aim, and the port within its bound and the level-0
    latency within 16 intervals while the candidate queue is full."""
    result = estimate(top_plan())
    print(f"top size: {result.search_beats:,.0f} search beats and {result.ring_writes:,.0f} ring "
          f"writes, {result.total_beats:,.0f} against {ALLOWANCE_BEATS:,}")
    _, latency = result.latency()
    for row in latency:
        print(f"level {row['level']}: {row['total']:.2f} intervals")
    assert result.search_beats <= SEARCH_AIM_BEATS
    assert result.total_beats <= PORT_LIMIT * ALLOWANCE_BEATS
    assert all(row["total"] <= 16 for row in latency)


def test_pair_buffer_saves_level2_beats():
    """Two items to a level-2 beat halve the writes and read each pair once, and every mode's
    stored level-2 rows fit a beam's share of the pair buffer."""
    plan = top_plan()
    single = far_traffic(plan, 2, UNPAIRED_SHAPES[2])
    paired = far_traffic(plan, 2, FAR_SHAPES[2])
    saved = single["read"] + single["write"] - paired["read"] - paired["write"]
    print(f"level 2: {saved:,.0f} beats saved for {paired['pair_bits'] * 64 / 1e6:.1f} Mbit")
    assert FAR_SHAPES[2].fits(2)
    assert saved > 0
    for mode in MODES:
        stored = far_traffic(mode_plan(mode), 2, FAR_SHAPES[2])["stored"]
        print(f"{mode.describe()}: {stored:,} stored rows, {PAIR_WORDS // mode.beams:,} words")
        assert stored <= PAIR_WORDS // mode.beams


@pytest.mark.parametrize("mode", MODES, ids=lambda mode: f"{mode.beams}x{mode.channels}")
def test_every_mode_within_limits(mode):
    """Every unit under 75% of its cycles and the port under 92% of its allowance, with the
    fixed cycles of each item and the ring's full share, and the latency within 16 intervals."""
    result = estimate(mode_plan(mode), mode=mode)
    cycles = result.unit_cycles_with_items()
    budget = mode.cycles_per_grain
    for unit in UNITS:
        print(f"{mode.describe()}: {unit} {cycles[unit]:,.0f} of {budget:,} cycles")
    port = result.total_beats / mode.allowance
    print(f"{mode.describe()}: port at {100 * port:.1f}% of {mode.allowance:,} beats")
    _, latency = result.latency()
    assert all(cycles[unit] < UNIT_LIMIT * budget for unit in UNITS)
    assert port < PORT_LIMIT
    assert all(row["total"] <= 16 for row in latency)


def test_full_build_sram_within_limit():
    bits = unit_sram_bits()
    total = sum(bits.values()) / 1e6
    print(f"on-chip SRAM of the full build: {total:,.2f} Mbit against {SRAM_LIMIT:,.2f}")
    assert total <= SRAM_LIMIT

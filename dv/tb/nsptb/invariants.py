"""Run invariants"""

from collections import Counter, defaultdict
from dataclasses import dataclass

import numpy as np

from nspmodel.errlog import LOG_SPAN_MAX
from nspmodel.plan import unroll_tracks
from nspmodel.tracks import row_counts, sum_along_tracks

from .svpackage import nsp_pkg

GROUP_CHANNELS = 32
INGEST_COUNTERS = ("CountReceived", "CountFlaggedGap", "CountFlaggedReject", "CountFlaggedShort",
                   "CountFlaggedOff", "CountFlaggedQuar")
RFI_COUNTERS = ("CountExcised", "CountMasked")
HEADER_FIELDS = ("beam", "grain", "level", "epoch", "state", "prime_start", "flush")


@dataclass
class LogEntry:
    """One error log entry as the log registers show it."""

    kind: str
    unit: str
    beam: int
    first: int
    last: int
    detail: int
    count: int

    def covers(self, grain):
        return self.first <= grain <= self.last

    def __str__(self):
        return (f"{self.kind} {self.unit} beam {self.beam} grains {self.first} to {self.last} "
                f"count {self.count} detail 0x{self.detail:04x}")


@dataclass
class Injected:
    """An error the test caused: its key, the grains it may be logged at and how many events.

    A fault whose grain the test cannot place exactly gives the lowest and highest grain that
    its events may carry. events of None means at least one."""

    kind: str
    unit: str
    beam: int
    low: int
    high: int
    events: int = None

    def key(self):
        return (self.kind, self.unit, self.beam)

    def __str__(self):
        return f"{self.kind} {self.unit} beam {self.beam} grains {self.low} to {self.high}"


def names_of(enum):
    return {value: name for name, value in nsp_pkg().enums[enum].items()}


async def read_counter(bench, beam, name):
    registers = bench.registers
    select = beam << registers.const("CounterBeamLsb") \
        | registers.const(name) << registers.const("CounterIndexLsb")
    await registers.write("COUNTER_SELECT", select)
    return await registers.read("COUNTER_DATA")


async def read_counters(bench, beams, names=INGEST_COUNTERS + RFI_COUNTERS):
    """Read the named counters of every beam through the counter window."""
    return {beam: {name: await read_counter(bench, beam, name) for name in names}
            for beam in range(beams)}


async def close_log(bench, poll=16, limit=20000):
    """Write LOG_CLOSE and wait until its pass has pushed every open entry."""
    registers = bench.registers
    await registers.write("LOG_CLOSE", 1)
    start = bench.clock.cycle
    while await registers.read("LOG_CLOSE"):
        if bench.clock.cycle - start > limit:
            raise AssertionError(f"LOG_CLOSE still reads 1 after {limit} cycles")
        await bench.clock.cycles(poll)
    bench.log.info("LOG_CLOSE pass ended at cycle %d", bench.clock.cycle)


async def drain_log(bench, limit=None):
    """Pop every error log entry, or the first limit of them, and return them with
    LOG_OVERFLOW."""
    registers = bench.registers
    kinds = names_of("error_kind_e")
    units = names_of("unit_e")
    entries = []
    while (limit is None or len(entries) < limit) and await registers.read("LOG_LEVEL"):
        word0 = await registers.read("LOG_WORD0")
        first = await registers.read("LOG_WORD1")
        last = await registers.read("LOG_WORD2")
        word3 = await registers.read("LOG_WORD3")
        entries.append(LogEntry(kinds.get(word0 & 0x1F, word0 & 0x1F),
                                units.get(word0 >> 8 & 0xF, word0 >> 8 & 0xF), word0 >> 16,
                                first, last, word3 & 0xFFFF, word3 >> 16))
        await registers.write("LOG_POP", 0)
    overflow = await registers.read("LOG_OVERFLOW")
    for entry in entries:
        bench.log.info("log entry: %s", entry)
    bench.log.info("error log drained: %d entries, LOG_OVERFLOW %d", len(entries), overflow)
    return entries, overflow


def level0_counts(items, beam):
    """Valid channel-samples that reached the transform, per beam, from row 0 of each level-0
    item. Row 0 has no delay, so its grain count is the grain's valid channel-samples."""
    total = 0
    for item in items:
        header = item["header"]
        if header["beam"] != beam or header["level"] != 0 or not item["rows"]:
            continue
        first = item["rows"][0]
        if first["row"] != 0:
            raise AssertionError(f"level-0 item of beam {beam} grain {header['grain']} starts "
                                 f"at row {first['row']}")
        total += first["count"]
    return total


def check_accounting(config, counters, tiles, delivered, items, log, lost=None):
    """Every channel-sample of a released tile is passed on or flagged with one cause.

    tiles[beam] is the number of tiles the run released and delivered[beam] the
    channel-samples of the good packets it sent, both from the test's own bookkeeping.
    lost[beam] is the channel-samples of stored packets that the test made unreadable with an
    uncorrectable payload word, which ingest counts as rejected. The passed-on samples are
    checked against row 0 of the beam's level-0 items together with the cleaning counters, so
    a sample that ingest passes on but the transform never sees fails."""
    problems = []
    tile = GROUP_CHANNELS * config.span
    lost = lost or {}
    for beam, values in counters.items():
        received = values["CountReceived"]
        unreadable = lost.get(beam, 0)
        released = (tile * received + values["CountFlaggedGap"] + values["CountFlaggedReject"]
                    - unreadable)
        if released != tile * tiles[beam]:
            problems.append(f"beam {beam}: {released} channel-samples received or flagged, "
                            f"{tile * tiles[beam]} in the {tiles[beam]} tiles released")
        stored = tile * received - values["CountFlaggedShort"]
        if stored != delivered[beam]:
            problems.append(f"beam {beam}: {stored} channel-samples stored by the counters, "
                            f"{delivered[beam]} sent in good packets")
        passed = stored - values["CountFlaggedOff"] - values["CountFlaggedQuar"] - unreadable
        seen = level0_counts(items, beam) + values["CountExcised"] + values["CountMasked"]
        if seen != passed:
            problems.append(f"beam {beam}: {passed} channel-samples passed on by ingest, "
                            f"{seen} counted by the transform's row 0 and the cleaning "
                            f"counters")
        log.info("beam %d accounting: %d tiles, %d received, gap %d, reject %d of which %d "
                 "unreadable, short %d, off %d, quarantine %d, passed %d, row 0 plus excised "
                 "and masked %d", beam, tiles[beam], received, values["CountFlaggedGap"],
                 values["CountFlaggedReject"], unreadable, values["CountFlaggedShort"],
                 values["CountFlaggedOff"], values["CountFlaggedQuar"], passed, seen)
    return problems


def compare_rows(expected, observed, beams, log, limit=10):
    """Compare the observed items of the given beams with the model's, beat for beat.

    Both lists hold items as {"header", "rows"} in stream order. Items of other beams are left
    out on both sides, so a faulted beam does not hide a difference on a healthy one."""
    want = [item for item in expected if item["header"]["beam"] in beams]
    got = [item for item in observed if item["header"]["beam"] in beams]
    problems = []
    for index, (model, design) in enumerate(zip(want, got)):
        name = (f"item {index} (beam {model['header']['beam']} grain {model['header']['grain']} "
                f"level {model['header']['level']})")
        for field in HEADER_FIELDS:
            if design["header"][field] != model["header"][field]:
                problems.append(f"{name}: header {field} {design['header'][field]}, model "
                                f"{model['header'][field]}")
        if len(design["rows"]) != len(model["rows"]):
            problems.append(f"{name}: {len(design['rows'])} rows, model {len(model['rows'])}")
        for row_want, row_got in zip(model["rows"], design["rows"]):
            for field in ("subband", "row", "count", "last"):
                if row_got[field] != row_want[field]:
                    problems.append(f"{name} row {row_want['row']}: {field} {row_got[field]}, "
                                    f"model {row_want[field]}")
            if list(row_got["sample"]) != list(row_want["sample"]):
                problems.append(f"{name} row {row_want['row']}: samples {row_got['sample']}, "
                                f"model {row_want['sample']}")
        if len(problems) >= limit:
            break
    if len(got) != len(want) and len(problems) < limit:
        problems.append(f"{len(got)} items of beams {sorted(beams)}, model {len(want)}")
    log.info("row stream of beams %s: %d items compared, %d problems", sorted(beams),
             min(len(want), len(got)), len(problems))
    return problems


def check_log(entries, overflow, injected, log, ignore=(), coalesced=True,
              span_max=LOG_SPAN_MAX):
    """Every injected error lies in exactly one entry of its key, and the log holds nothing else.

    ignore lists (kind, unit) pairs that the run causes besides its faults and that this check
    leaves alone. With coalesced set, entries of one key must not overlap, which holds for
    errors found before nsp_cluster retires their grain. An entry that reached span_max grains
    was pushed full, and the next event of its key opens a new entry even inside its span, so
    such an entry may be overlapped."""
    problems = []
    if overflow:
        problems.append(f"LOG_OVERFLOW is {overflow}, so entries were lost")
    by_key = defaultdict(list)
    for entry in entries:
        if (entry.kind, entry.unit) in ignore:
            continue
        by_key[(entry.kind, entry.unit, entry.beam)].append(entry)
    wanted = defaultdict(list)
    for error in injected:
        wanted[error.key()].append(error)
    for key, errors in wanted.items():
        found = by_key.pop(key, [])
        if not found:
            problems.append(f"no log entry for {errors[0]}")
            continue
        for error in errors:
            matching = [entry for entry in found
                        if entry.first <= error.high and entry.last >= error.low]
            if not matching:
                problems.append(f"{error}: no entry of its key covers its grains, entries "
                                f"{[str(entry) for entry in found]}")
        spans = sorted((entry.first, entry.last) for entry in found)
        overlaps = [first for (start, last), (first, _) in zip(spans, spans[1:])
                    if first <= last and last - start + 1 < max(span_max, 1)]
        if overlaps and coalesced:
            problems.append(f"{len(overlaps)} entries of {key} overlap the one before, first at "
                            f"grain {overlaps[0]}, so one grain's errors lie in several entries")
        events = [error.events for error in errors]
        logged = sum(entry.count for entry in found)
        if None not in events and logged != sum(events):
            problems.append(f"{key}: {logged} events logged, {sum(events)} injected")
        stray = [entry for entry in found if not any(
            entry.first <= error.high and entry.last >= error.low for error in errors)]
        for entry in stray:
            problems.append(f"entry outside every injected span: {entry}")
    for key, found in by_key.items():
        for entry in found:
            problems.append(f"entry with no injected error: {entry}")
    log.info("error log against %d injected errors: %d problems", len(injected), len(problems))
    return problems


def delivered_samples(packets):
    """Channel-samples per beam of the good packets sent, counted packet by packet."""
    samples = Counter()
    for packet in packets:
        if set(packet.faults) <= {"reordered", "short"}:
            samples[packet.beam] += packet.count * GROUP_CHANNELS
    return samples


async def check_run(bench, config, items, tiles, delivered, injected, ignore=(), lost=None):
    """Check the sample accounting, the error log and return every problem found.

    The row-stream comparison needs the model's items and is made by the caller with
    compare_rows, because a faulted beam's items are compared separately."""
    counters = await read_counters(bench, config.beams)
    problems = check_accounting(config, counters, tiles, delivered, items, bench.log, lost)
    entries, overflow = await drain_log(bench)
    problems += check_log(entries, overflow, injected, bench.log, ignore)
    return problems, counters, entries


def cleaned_record(cleaned, beam):
    """The cleaned values and weights [channels, samples] of one beam and their first grain."""
    spans = sorted((first, values, weights) for number, first, values, weights in cleaned
                   if number == beam)
    values = np.concatenate([values for _, values, _ in spans], axis=1).astype(np.int64)
    weights = np.concatenate([weights for _, _, weights in spans], axis=1).astype(np.int64)
    return spans[0][0], values, weights


def level_record(values, weights, level):
    """Ladder samples and weights of a level from the cleaned level-0 record."""
    channels = values.shape[0]
    return (values.reshape(channels, -1, 1 << level).sum(axis=2),
            weights.reshape(channels, -1, 1 << level).sum(axis=2))


def observed_rows(items, beam, level):
    """{(row, grain): (samples, count)} of the observed items of one beam and level."""
    rows = {}
    samples = 8 >> level
    for item in items:
        header = item["header"]
        if header["beam"] == beam and header["level"] == level:
            for row in item["rows"]:
                values = [value - (1 << 16) if value >> 15 else value
                          for value in list(row["sample"])[:samples]]
                rows[(row["row"], header["grain"])] = (values, row["count"])
    return rows


def check_tracks(plan, cleaned, items, beam, level, log, limit=10):
    """Each row grain equals the integer sum along its quantized track.

    The expected rows are summed channel by channel along the unrolled tracks of the plan from
    the model's cleaned samples, and the counts come from the weight plane run row by row, so
    neither uses the model's transform. The record must start at the beam's prime start, and
    the far stages must neither shift nor saturate."""
    first, values, weights = cleaned_record(cleaned, beam)
    level_values, level_weights = level_record(values, weights, level)
    samples = 8 >> level
    seen = observed_rows(items, beam, level)
    rows = sorted({row for row, _ in seen})
    offsets = unroll_tracks(plan)
    sums = sum_along_tracks(offsets, level_values, range(plan.delay))
    item_counts = level_weights.reshape(level_weights.shape[0], -1, samples).sum(axis=2)
    counts = row_counts(plan, item_counts, samples)
    problems = []
    for (row, grain), (got, count) in sorted(seen.items()):
        index = grain - first
        want = [int(value) for value in sums[row, index * samples:(index + 1) * samples]]
        if got != want or count != int(counts[row, index]):
            problems.append(f"beam {beam} level {level} row {row} grain {grain}: samples {got} "
                            f"count {count}, track sums {want} count {int(counts[row, index])}")
            if len(problems) >= limit:
                break
    log.info("beam %d level %d: %d row grains of rows %d to %d against their track sums, "
             "%d problems", beam, level, len(seen), rows[0] if rows else 0,
             rows[-1] if rows else 0, len(problems))
    return problems


def check_count_bound(plan, cleaned, items, beam, level, rows, log, limit=10):
    """No row's count for an item is below n_s times the valid input samples behind any one of
    its level samples, so no window count undercounts what the window reads.

    The bound of the Transform section holds where every channel's samples of an item are all
    valid or all flagged, which the check confirms first from the cleaned weights."""
    first, values, weights = cleaned_record(cleaned, beam)
    _, level_weights = level_record(values, weights, level)
    channels = weights.shape[0]
    per_item = weights.reshape(channels, -1, 8)
    partial = np.count_nonzero((per_item.sum(axis=2) % 8) != 0)
    if partial:
        return [f"beam {beam}: {partial} channel grains are partly flagged, so the count bound "
                f"does not apply to this run"]
    samples = 8 >> level
    offsets = unroll_tracks(plan)
    valid = dict(zip(rows, sum_along_tracks(offsets, level_weights, rows)))
    problems = []
    checked = 0
    for (row, grain), (_, count) in sorted(observed_rows(items, beam, level).items()):
        if row not in valid:
            continue
        index = grain - first
        peak = int(valid[row][index * samples:(index + 1) * samples].max())
        checked += 1
        if count < samples * peak and len(problems) < limit:
            problems.append(f"beam {beam} level {level} row {row} grain {grain}: count "
                            f"{count} below {samples} x {peak} valid samples behind one "
                            f"level sample")
    log.info("beam %d level %d: %d row grains of rows %d to %d checked against the count "
             "bound, %d problems", beam, level, checked, rows[0], rows[-1], len(problems))
    return problems

"""Top-level model"""

from bisect import bisect_right
from collections import Counter, defaultdict
from dataclasses import dataclass, field

import numpy as np

from .boxcar import Boxcar
from .cand import CandidateWriter
from .cluster import ClusterHit, Clusterer
from .config import GRAIN_SAMPLES, GROUP_CHANNELS, NUM_LEVELS
from .fdmt import Transform
from .ingest import SEARCHING, Ingest
from .ladder import LadderItem, ladder_levels, work_order
from .plan import compute_plan
from .rfi import Cleaner, clean_span
from .streams import ItemHeader, RowBeat, row_beats

ENTRY_STATES = ("off", "prime", "quarantine", "rejoin")
GRAIN_SPACE = 1 << 32
FOLLOW_GRAINS = 1 << 30


@dataclass
class Results:
    """Everything the model produced, each list in global work order."""

    tiles: list = field(default_factory=list)
    cleaned: list = field(default_factory=list)
    ladder: list = field(default_factory=list)
    row_beats: list = field(default_factory=list)
    hits: list = field(default_factory=list)
    candidates: list = field(default_factory=list)
    descriptors: list = field(default_factory=list)
    triggers: list = field(default_factory=list)
    events: list = field(default_factory=list)
    counters: dict = field(default_factory=dict)
    passed: dict = field(default_factory=dict)


class Model:
    """The block from packets to candidate descriptors and trigger records.

    Follows the Design, Packet input, Cleaning, Transform and Search sections
    of the Novara-SPS specification. Every enabled beam enters PRIME at
    prime_start (grain 0 unless given) and other beams start OFF.
    state_changes maps a grain to {beam: state} for the states a beam can
    enter ("off", "prime", "quarantine" or "rejoin"). Each change takes
    effect at that grain, which must start a packet span. PRIME and REJOIN
    become RUN once they have lasted 4D input samples, and a confirmed
    sequence jump re-primes every searching beam at the new head. The model
    runs one configuration and takes every memory read as good. Items carry
    the epoch slot given as epoch, or from a grain in epoch_changes on, the
    slot that it maps that grain to, as after a commit that changes only
    beam enables or thresholds that the model's configuration does not use.
    With inclusive_threshold set, the boxcars take every window inside the
    S/N contract band around CAND_THRESHOLD as a hit.
    """

    def __init__(self, config, plan=None, host_mask=None, prime_start=0, state_changes=None,
                 epoch=0, epoch_changes=None, inclusive_threshold=False):
        self.config = config
        self.epoch = epoch
        self.epoch_changes = sorted((epoch_changes or {}).items())
        self.plan = plan or compute_plan(config.channels, config.delay, config.top_frequency,
                                         config.bottom_frequency)
        self.host_mask = (np.zeros(config.channels, dtype=bool) if host_mask is None
                          else np.asarray(host_mask, dtype=bool))

        # Build each beam's timeline of entered states
        self.timeline = {beam: [(0, "off")] for beam in range(config.beams)}
        for beam in config.enabled:
            self._enter(beam, prime_start, "prime")
        for grain, changes in sorted((state_changes or {}).items()):
            for beam, state in changes.items():
                self._enter(beam, grain, state)

        self.cleaners = {beam: Cleaner(config) for beam in range(config.beams)}
        self.transforms = {(beam, level): Transform(self.plan, level, config.far_shift)
                           for beam in range(config.beams) for level in range(NUM_LEVELS)}
        self.boxcars = {}
        for beam in range(config.beams):
            for level in range(NUM_LEVELS):
                first_row = self.plan.level_low_row(level) if level else 0
                self.boxcars[(beam, level)] = Boxcar(config, level, first_row,
                                                     config.delay - first_row,
                                                     inclusive_threshold)
        self.clusterer = Clusterer(config)
        self.writer = CandidateWriter(config)
        self.results = Results()
        self.pending = defaultdict(dict)

    def _enter(self, beam, grain, state):
        """Record that a beam enters a state at a grain."""
        if state not in ENTRY_STATES:
            raise ValueError(f"a beam cannot be put in state {state}")
        if grain % self.config.grains_per_span:
            raise ValueError("a state change must fall on the first grain of a packet span")
        timeline = [entry for entry in self.timeline[beam] if entry[0] < grain]
        self.timeline[beam] = timeline + [(grain, state)]

    def _entry(self, beam, grain):
        timeline = self.timeline[beam]
        return timeline[bisect_right([start for start, _ in timeline], grain) - 1]

    def beam_state(self, beam, grain):
        """State of a beam at a grain.

        Follows "Beam states" in the Errors, beam states and configuration
        section of the Novara-SPS specification.
        """
        start, state = self._entry(beam, grain)
        if state in ("prime", "rejoin") and (grain - start) * GRAIN_SAMPLES >= 4 * self.config.delay:
            return "run"
        return state

    def epoch_at(self, grain):
        """Epoch slot of the items of a grain."""
        slot = self.epoch
        for start, changed in self.epoch_changes:
            if grain >= start:
                slot = changed
        return slot

    def prime_start(self, beam, grain):
        """The grain of the latest PRIME or REJOIN entry at or before grain, else 0.

        After 2^30 grains of search the prime start follows the grain that ingest looks up, the
        first of the packet span, 2^30 grains behind, as "Beam states" in the Errors, beam
        states and configuration section describes. Ingest looks a searching beam up at every
        span, so the prime start has followed every lookup since then.
        """
        starts = [start for start, state in self.timeline[beam]
                  if start <= grain and state in ("prime", "rejoin")]
        start = starts[-1] if starts else 0
        lookup = grain - grain % self.config.grains_per_span
        if self.beam_state(beam, lookup) in SEARCHING and lookup - start >= FOLLOW_GRAINS:
            return (lookup - FOLLOW_GRAINS) % GRAIN_SPACE
        return start

    def run(self, packets, input_stopped=True, poisoned=()):
        """Take packets in arrival order and produce every item they complete. poisoned holds
        (sequence, beam, group, sample) of stored samples whose payload word is uncorrectable."""
        config = self.config
        ingest = Ingest(config, self.beam_state, poisoned)
        for packet in packets:
            resyncs = len(ingest.resyncs)
            ingest.accept(packet)
            if len(ingest.resyncs) > resyncs:
                self._reprime(ingest.resyncs[-1])
            self._take_tiles(ingest)
        if input_stopped:
            ingest.input_stopped()
            self._take_tiles(ingest)

        # Gather the counters of every unit per beam
        self.results.events = list(ingest.events)
        self.results.passed = dict(ingest.passed)
        counters = {beam: Counter(ingest.counters[beam]) for beam in range(config.beams)}
        for beam in range(config.beams):
            counters[beam].update(self.cleaners[beam].counters)
            counters[beam].update(self.writer.beam_counters.get(beam, {}))
            for level in range(NUM_LEVELS):
                counters[beam]["CountSaturated"] += self.transforms[(beam, level)].saturations
                counters[beam].update(self.boxcars[(beam, level)].counters)
        self.results.counters = counters
        self.results.descriptors = list(self.writer.descriptors)
        self.results.triggers = list(self.writer.triggers)
        return self.results

    def _reprime(self, grain):
        for beam in range(self.config.beams):
            if self.beam_state(beam, grain) in SEARCHING:
                self._enter(beam, grain, "prime")

    def _take_tiles(self, ingest):
        """Gather released tiles into spans and process every complete span."""
        config = self.config
        while ingest.released:
            tile = ingest.released.pop(0)
            self.results.tiles.append(tile)
            self.pending[tile.sequence][(tile.beam, tile.group)] = tile
            if len(self.pending[tile.sequence]) == config.beams * config.groups:
                self._span(tile.sequence, self.pending.pop(tile.sequence))

    def _span(self, sequence, tiles):
        """Clean, decimate, transform and search one span of every beam in work order.

        Follows "Work order" and "Work-item header" in the Design section of
        the Novara-SPS specification. A beam that leaves the search at the
        span's first grain sends its header-only flush item in its place
        among the level-0 items.
        """
        config = self.config
        span = config.span
        first_grain = sequence * span // GRAIN_SAMPLES
        items = {}
        searching = []
        leaving = []
        for beam in range(config.beams):
            state = self.beam_state(beam, first_grain)
            if state not in SEARCHING:
                if first_grain > 0 and self.beam_state(beam, first_grain - 1) in SEARCHING:
                    leaving.append(beam)
                continue
            searching.append(beam)

            # Assemble the beam's channels by samples
            power = np.zeros((config.channels, span), dtype=np.int64)
            present = np.zeros((config.channels, span), dtype=bool)
            for group in range(config.groups):
                tile = tiles[(beam, group)]
                channels = slice(group * GROUP_CHANNELS, (group + 1) * GROUP_CHANNELS)
                power[channels] = tile.power.T
                present[channels] = tile.present[None, :]

            # Restart every unit's history at the prime start, then clean
            restart = first_grain == self.prime_start(beam, first_grain)
            if restart:
                for level in range(NUM_LEVELS):
                    self.transforms[(beam, level)].reset()
                    self.boxcars[(beam, level)].prime(first_grain, seed=state == "prime")
            values, weights = clean_span(self.cleaners[beam], power, present, self.host_mask,
                                         restart)
            self.results.cleaned.append((beam, first_grain, values, weights))

            # Form the levels of every grain
            for offset in range(span // GRAIN_SAMPLES):
                window = slice(offset * GRAIN_SAMPLES, (offset + 1) * GRAIN_SAMPLES)
                for level, (level_values, level_weights) in enumerate(
                        ladder_levels(values[:, window], weights[:, window])):
                    items[(level, beam, first_grain + offset)] = LadderItem(
                        beam, level, first_grain + offset, level_values, level_weights)

        # Place flush items where the leaving beam's items would stand
        order = work_order(searching, span, sequence)
        for beam in leaving:
            position = sum(1 for _, other, _ in order if other < beam)
            order.insert(position, (0, beam, None))

        for level, beam, grain in order:
            if grain is None:
                self._flush_item(beam, first_grain)
            else:
                self._item(items[(level, beam, grain)], first_grain)

    def _flush_item(self, beam, grain):
        """Send the header-only item of a beam that leaves the search."""
        header = ItemHeader(beam, grain, 0, self.epoch_at(grain), self.beam_state(beam, grain),
                            self.prime_start(beam, grain - 1), True)
        self.results.row_beats.append(RowBeat(True, header, last=True))
        self.results.hits.append((header, []))
        self._cluster(header, [])

    def _item(self, item, first_grain):
        """Transform, search and cluster one work item."""
        beam, level, grain = item.beam, item.level, item.grain
        self.results.ladder.append(item)
        prime_start = self.prime_start(beam, grain)
        header = ItemHeader(beam, grain, level, self.epoch_at(grain),
                            self.beam_state(beam, first_grain),
                            prime_start, level == 0 and grain == prime_start)
        rows, counts = self.transforms[(beam, level)].step(item.values, item.counts)
        first_row = self.plan.level_low_row(level) if level else 0
        self.results.row_beats.extend(row_beats(header, rows, counts, first_row))

        hits = self.boxcars[(beam, level)].step(grain, rows[first_row:], counts[first_row:])
        self.results.hits.append((header, hits))
        self._cluster(header, [ClusterHit(beam, level, hit.row, grain, hit.sample, hit.width,
                                          hit.snr, hit.value) for hit in hits])

    def _cluster(self, header, hits):
        """Cluster one item's hits and write the candidates and triggers it makes. The item's
        first sample time reaches the writer as the search's progress ahead of its triggers."""
        candidates, triggers = self.clusterer.item(header, hits)
        for candidate in candidates:
            self.results.candidates.append(candidate)
            self.writer.candidate(candidate)
        self.writer.progress(GRAIN_SAMPLES * header.grain)
        for event in triggers:
            self.writer.trigger(event)

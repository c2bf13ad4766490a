"""Event clustering"""

from dataclasses import dataclass, field

from .config import GRAIN_SAMPLES, NUM_LEVELS

SLOTS = 16
HIT_COUNT_MAX = 0xFFFF
TIME_BITS = 35


def time_difference(first, second):
    """first - second modulo 2^35, read as a signed 35-bit number."""
    half = 1 << (TIME_BITS - 1)
    return (first - second + half) % (1 << TIME_BITS) - half


def earlier(first, second):
    return first if time_difference(first, second) <= 0 else second


def later(first, second):
    return first if time_difference(first, second) >= 0 else second


@dataclass
class ClusterHit:
    """A hit in input-sample coordinates. Follows "Clustering" in the Search section."""

    beam: int
    level: int
    row: int
    grain: int
    sample: int
    width: int
    snr: int
    value: float = field(default=None, compare=False)

    @property
    def sweep(self):
        return self.row << self.level

    @property
    def time(self):
        return (GRAIN_SAMPLES * self.grain + ((self.sample + 1) << self.level) - 1) \
            % (1 << TIME_BITS)

    @property
    def log_width(self):
        return self.width + self.level


def better(first, second):
    """True when first is the better peak: S/N, then narrower, smaller sweep, earlier, lower
    level."""
    first_key = (-first.snr, first.log_width, first.sweep)
    second_key = (-second.snr, second.log_width, second.sweep)
    if first_key != second_key:
        return first_key < second_key
    step = time_difference(first.time, second.time)
    if step:
        return step < 0
    return first.level < second.level


@dataclass
class Cluster:
    """One open cluster slot."""

    peak: ClusterHit
    order: int
    sweep_low: int = 0
    sweep_high: int = 0
    time_low: int = 0
    time_high: int = 0
    width_low: int = 0
    width_high: int = 0
    hits: int = 1
    triggered: bool = False

    @classmethod
    def open(cls, hit, order):
        return cls(hit, order, hit.sweep, hit.sweep, hit.time, hit.time, hit.log_width,
                   hit.log_width)

    def matches(self, hit, config):
        return (self.sweep_low - config.link_sweep <= hit.sweep <= self.sweep_high + config.link_sweep
                and time_difference(hit.time, self.time_low) >= -config.link_time
                and time_difference(hit.time, self.time_high) <= config.link_time
                and self.width_low - config.link_width <= hit.log_width
                <= self.width_high + config.link_width)

    def absorb(self, other):
        """Merge another cluster or a lone hit's cluster into this one."""
        self.sweep_low = min(self.sweep_low, other.sweep_low)
        self.sweep_high = max(self.sweep_high, other.sweep_high)
        self.time_low = earlier(self.time_low, other.time_low)
        self.time_high = later(self.time_high, other.time_high)
        self.width_low = min(self.width_low, other.width_low)
        self.width_high = max(self.width_high, other.width_high)
        self.hits = min(self.hits + other.hits, HIT_COUNT_MAX)
        self.order = min(self.order, other.order)
        if better(other.peak, self.peak):
            self.peak = other.peak
        self.triggered = self.triggered or other.triggered


@dataclass
class Candidate:
    """candidate_t. Follows "Clustering" in the Search section."""

    beam: int
    level: int
    epoch: int
    sweep: int
    sample_time: int
    width: int
    snr: int
    sweep_low: int
    sweep_high: int
    time_low: int
    time_high: int
    hits: int
    forced: bool = False
    flushed: bool = False
    value: float = field(default=None, compare=False)


@dataclass
class BeamClusters:
    """The 16 cluster slots and level progress of one beam."""

    slots: list = field(default_factory=lambda: [None] * SLOTS)
    progress: list = field(default_factory=lambda: [None] * NUM_LEVELS)

    def restart(self, grain):
        """Set every level that has had an item to the end of the grain before grain."""
        end = (GRAIN_SAMPLES * grain - 1) % (1 << TIME_BITS)
        self.progress = [None if progress is None else end for progress in self.progress]

    def horizon(self):
        """Earliest progress over the levels that have had an item, or None before any."""
        horizon = None
        for progress in self.progress:
            if progress is not None:
                horizon = progress if horizon is None else earlier(horizon, progress)
        return horizon


class Clusterer:
    """nsp_cluster over every beam, fed item by item in work order.

    Follows "Clustering" in the Search section of the Novara-SPS
    specification. item() takes the configuration of the item's epoch, or
    the one given here, and returns the candidates and trigger events that
    the item produced, in the order they are made. A trigger event is a
    Candidate of the cluster as it stands after the hit that fired it.
    """

    def __init__(self, config):
        self.config = config
        self.beams = {}
        self.opened = 0
        self.epoch = None

    def item(self, header, hits, config=None):
        config = config or self.config
        candidates, triggers = [], []

        # Close the clusters of beams that a new epoch no longer configures
        if self.epoch is not None and header.epoch != self.epoch:
            for number in sorted(self.beams):
                if number >= config.beams:
                    candidates += self._close_all(number, header, self.beams[number])
        self.epoch = header.epoch
        beam = self.beams.setdefault(header.beam, BeamClusters())

        # Close everything on a flush item before its hits, and restart the progress
        if header.flush:
            candidates += self._close_all(header.beam, header, beam)
            beam.restart(header.grain)

        for hit in hits:
            matching = [index for index, cluster in enumerate(beam.slots)
                        if cluster is not None and cluster.matches(hit, config)]
            single = Cluster.open(hit, self.opened)
            self.opened += 1
            if matching:
                target = beam.slots[matching[0]]
                target.absorb(single)
                for index in matching[1:]:
                    target.absorb(beam.slots[index])
                    beam.slots[index] = None
                cluster = target
            else:
                free = [index for index, slot in enumerate(beam.slots) if slot is None]
                if not free:
                    oldest = min(range(SLOTS), key=lambda index: beam.slots[index].order)
                    candidates.append(self._candidate(beam.slots[oldest], header, forced=True))
                    beam.slots[oldest] = None
                    free = [oldest]
                beam.slots[free[0]] = single
                cluster = single

            # Trigger the first time the peak reaches the threshold
            if not cluster.triggered and cluster.peak.snr >= config.trigger_threshold:
                cluster.triggered = True
                triggers.append(self._candidate(cluster, header))

        # Close clusters that no later hit can reach, counting unseen levels as reached
        beam.progress[header.level] = (GRAIN_SAMPLES * header.grain + GRAIN_SAMPLES - 1) \
            % (1 << TIME_BITS)
        horizon = beam.horizon()
        for index, cluster in enumerate(beam.slots):
            if cluster is not None and time_difference(horizon, cluster.time_high) > config.link_time:
                candidates.append(self._candidate(cluster, header))
                beam.slots[index] = None
        return candidates, triggers

    def lose(self, beam, slot):
        """Free a slot whose table word came back uncorrectable. Its cluster is gone without a
        candidate, and later hits of its event open a new cluster. Returns the lost cluster."""
        clusters = self.beams.get(beam)
        if clusters is None:
            return None
        lost = clusters.slots[slot]
        clusters.slots[slot] = None
        return lost

    def _close_all(self, number, header, beam):
        """Close every open cluster of one beam as flushed, in slot order."""
        closed = []
        for index, cluster in enumerate(beam.slots):
            if cluster is not None:
                closed.append(self._candidate(cluster, header, flushed=True, beam=number))
                beam.slots[index] = None
        return closed

    def _candidate(self, cluster, header, forced=False, flushed=False, beam=None):
        peak = cluster.peak
        return Candidate(header.beam if beam is None else beam, peak.level, header.epoch,
                         peak.sweep, peak.time, peak.width, peak.snr, cluster.sweep_low,
                         cluster.sweep_high, cluster.time_low, cluster.time_high, cluster.hits,
                         forced, flushed, peak.value)

"""Beam fault reactions"""

from dataclasses import dataclass, field

from .config import GRAIN_SAMPLES

SEARCHING = ("prime", "run", "rejoin")


@dataclass
class SpanReport:
    """What ingest reports for one finished span of one beam."""

    beam: int
    grain: int
    all_missing: bool
    complete: bool


@dataclass
class BeamRecord:
    stall: int = 0
    stall_first: int = 0
    serve: int = 0
    state: str = "off"
    start: int = 0


@dataclass
class Reactions:
    """State changes and control-unit events that a run's span reports cause."""

    changes: dict = field(default_factory=dict)
    events: list = field(default_factory=list)

    def enter(self, grain, beam, state):
        self.changes.setdefault(grain, {})[beam] = state


def react(config, reports, stall_grains, quarantine_grains, prime_start=0):
    """Follow "Fault reactions" in the Errors, beam states and configuration section.

    Every enabled beam primes at prime_start. A change that a span report makes takes effect
    at the beam's next span. Returns the state changes as the Model takes them and the ErrStall
    events as (beam, first grain, span, grains)."""
    grains_per_span = config.grains_per_span
    records = {beam: BeamRecord(state="prime" if beam in config.enabled else "off",
                                start=prime_start) for beam in range(config.beams)}
    result = Reactions()
    for report in reports:
        record = records[report.beam]
        following = report.grain + grains_per_span
        if record.state in SEARCHING:
            if report.all_missing:
                if not record.stall:
                    record.stall_first = report.grain
                record.stall += grains_per_span
                if stall_grains and record.stall >= stall_grains:
                    result.events.append((report.beam, record.stall_first,
                                          record.stall - 1, record.stall))
                    record.state = "quarantine"
                    record.serve = quarantine_grains
                    record.stall = 0
                    result.enter(following, report.beam, "quarantine")
            else:
                record.stall = 0
        elif record.state == "quarantine":
            record.serve = max(0, record.serve - grains_per_span)
            if not record.serve and report.complete:
                record.state = "rejoin"
                result.enter(following, report.beam, "rejoin")
    return result


def rejoin_grain(changes, beam):
    """First grain at which the beam rejoins, or None."""
    for grain in sorted(changes):
        if changes[grain].get(beam) == "rejoin":
            return grain
    return None


"""Error log coalescing"""

from dataclasses import dataclass

from .config import GRAIN_SAMPLES, NEAR_STAGES, WIDTHS

COUNT_MAX = 0xFFFF
LOG_SPAN_MAX = 16
EVENT_SPAN_MAX = 0xFFFF
WORD_ERRORS = ("ErrCorrectable", "ErrUncorrectable")
READ_ERRORS = ("ErrUncorrectable", "ErrReadResponse")
WIDEST_WINDOW = 256


@dataclass(frozen=True)
class LogEvent:
    """One error event as a unit reports it to nsp_ctrl."""

    kind: str
    unit: str
    beam: int
    grain: int
    span: int = 0
    detail: int = 0


@dataclass
class Entry:
    """One coalesced log entry as the log registers show it."""

    kind: str
    unit: str
    beam: int
    first: int
    last: int
    count: int
    detail: int

    def key(self):
        return (self.kind, self.unit, self.beam)

    def __str__(self):
        return (f"{self.kind} {self.unit} beam {self.beam} grains {self.first} to {self.last} "
                f"count {self.count} detail 0x{self.detail:04x}")


def coalesce(events, span_max=LOG_SPAN_MAX):
    """Entries of a run once every entry has closed, in the order they close.

    Follows "Error log" in the Errors, beam states and configuration section. events are in
    the order nsp_ctrl takes them. An event joins its key's open entry while its grain is at
    most one past the entry's last grain, and an entry closes when its span reaches span_max
    or a later event of its key opens a new entry. Entries still open at the end close as the
    retired grain passes them, which orders keys only by timing, so compare the result as a
    multiset."""
    open_entries = {}
    closed = []
    for event in events:
        key = (event.kind, event.unit, event.beam)
        entry = open_entries.get(key)

        # Push the open entry when the event lies past it
        if entry is not None and event.grain > entry.last + 1:
            closed.append(open_entries.pop(key))
            entry = None

        # Open or extend the key's entry
        end = event.grain + event.span
        if entry is None:
            entry = Entry(event.kind, event.unit, event.beam, event.grain, end, 1, event.detail)
            open_entries[key] = entry
        else:
            entry.last = max(entry.last, end)
            entry.count = min(entry.count + 1, COUNT_MAX)

        # Push an entry whose span reached the limit
        if span_max and entry.last - entry.first + 1 >= span_max:
            closed.append(open_entries.pop(key))
    return closed + list(open_entries.values())


def ingest_events(events, grains_per_span):
    """LogEvents of the model's ingest events. A packet or tile event covers the packet span,
    and a payload word error the grain of its sample."""
    return [LogEvent(event.kind, "UnitIngest", event.beam, event.grain,
                     0 if event.kind in WORD_ERRORS else grains_per_span - 1, event.detail)
            for event in events]


def boxcar_record_reach(level):
    """Grains after the reading item whose output each field of a lost state record can change.

    Follows "Boxcar state errors" in the Errors, beam states and configuration section. The
    previous item feeds only the reading item, the prefix and restart count feed the windows up
    to the widest one, and the noise estimate keeps a reseed or a skipped update for good."""
    widest_items = WIDTHS[-1] // (GRAIN_SAMPLES >> level)
    return {"previous": 0, "prefix": widest_items - 1, "restart": widest_items - 1,
            "lagged": EVENT_SPAN_MAX, "estimate": EVENT_SPAN_MAX}


def boxcar_span(kind, level):
    """Span of an event of nsp_boxcar at a level. Only a lost record reaches later items."""
    if kind == "ErrUncorrectable":
        return max(boxcar_record_reach(level).values())
    return 0


def boxcar_read_span(kind):
    """Span of a boxcar read error of nsp_mem, as nsp_ctrl logs it. The event does not say which
    lag the beat held, and the prefix ring entry at the widest lag feeds the noise estimate."""
    return EVENT_SPAN_MAX if kind in READ_ERRORS else 0


def window_span(level):
    """Grains after an item's own whose boxcar windows still reach one of its final rows."""
    return WIDEST_WINDOW // (GRAIN_SAMPLES >> level) - 1


def far_word_span(level, delay, later):
    """Span of an uncorrectable far-engine word that changes one row of an item.

    Follows "Far engine word errors" in the Errors, beam states and configuration section.
    later is the number of far stages after the changed row's own. Their lags sum to at most
    D - 1 level samples, and each can take its count one item later than its samples, so the
    final rows change up to (D - 1 + later (n_s - 1)) / n_s items later, rounded down. The
    boxcar's windows then reach window_span(level) grains further.
    """
    if later == 0:
        return window_span(level)
    samples = GRAIN_SAMPLES >> level
    return (delay - 1 + later * (samples - 1)) // samples + window_span(level)


def pair_word_span(delay, channels):
    """Span of an uncorrectable pair buffer word, counted from the odd item that reads it.

    The word holds the item before, and a stage-6 row has the most far stages after it.
    """
    return far_word_span(2, delay, channels.bit_length() - 1 - NEAR_STAGES) - 1

"""Error log coalescing model"""

from nspmodel.errlog import (
    LogEvent, boxcar_read_span, boxcar_record_reach, boxcar_span, coalesce,
)


def event(grain, beam=1, kind="ErrGap", span=0, detail=0):
    return LogEvent(kind, "UnitIngest", beam, grain, span, detail)


def fields(entries):
    return [(entry.kind, entry.beam, entry.first, entry.last, entry.count, entry.detail)
            for entry in entries]


def test_consecutive_grains_share_an_entry():
    entries = coalesce([event(2, detail=7), event(2), event(3), event(4)])
    assert fields(entries) == [("ErrGap", 1, 2, 4, 4, 7)]


def test_grain_past_the_next_opens_a_new_entry():
    entries = coalesce([event(2), event(4), event(5)])
    assert fields(entries) == [("ErrGap", 1, 2, 2, 1, 0), ("ErrGap", 1, 4, 5, 2, 0)]


def test_keys_coalesce_apart():
    entries = coalesce([event(2, beam=0), event(2, beam=1), event(3, kind="ErrCrc", beam=0)])
    assert sorted(fields(entries)) == [("ErrCrc", 0, 3, 3, 1, 0), ("ErrGap", 0, 2, 2, 1, 0),
                                       ("ErrGap", 1, 2, 2, 1, 0)]


def test_span_limit_pushes_the_entry():
    entries = coalesce([event(grain) for grain in range(5)], span_max=2)
    assert fields(entries) == [("ErrGap", 1, 0, 1, 2, 0), ("ErrGap", 1, 2, 3, 2, 0),
                               ("ErrGap", 1, 4, 4, 1, 0)]


def test_span_limit_of_one_gives_every_event_an_entry():
    entries = coalesce([event(3), event(3), event(3)], span_max=1)
    assert fields(entries) == [("ErrGap", 1, 3, 3, 1, 0)] * 3


def test_event_span_raises_the_last_grain():
    entries = coalesce([event(4, span=1), event(6, span=1)])
    assert fields(entries) == [("ErrGap", 1, 4, 7, 2, 0)]


def test_lost_record_prefix_reaches_the_widest_window():
    assert [boxcar_record_reach(level)["prefix"] for level in range(3)] == [31, 63, 127]
    assert [boxcar_record_reach(level)["previous"] for level in range(3)] == [0, 0, 0]


def test_lost_record_span_covers_the_noise_estimate():
    assert [boxcar_span("ErrUncorrectable", level) for level in range(3)] == [65535] * 3
    assert boxcar_span("ErrCorrectable", 2) == 0
    assert boxcar_span("ErrPrefixRestart", 0) == 0


def test_boxcar_read_errors_take_the_largest_span():
    assert boxcar_read_span("ErrUncorrectable") == 65535
    assert boxcar_read_span("ErrReadResponse") == 65535
    assert boxcar_read_span("ErrCorrectable") == 0

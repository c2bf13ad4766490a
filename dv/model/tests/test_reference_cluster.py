"""Clustering and candidate self-checks"""

import struct

import pytest

from nspmodel.cand import CandidateWriter, descriptor
from nspmodel.cluster import SLOTS, Candidate, ClusterHit, Clusterer
from nspmodel.config import Config
from nspmodel.streams import ItemHeader


def cluster_config(**changes):
    settings = dict(beams=2, channels=64, delay=64, link_sweep=4, link_time=8, link_width=1,
                    trigger_threshold=600, trigger_holdoff=100, dump_pre=10, dump_post=20)
    settings.update(changes)
    return Config(**settings)


def feed(clusterer, items):
    """Run (level, grain, flush, hits) items for beam 0 and collect the output."""
    candidates, triggers = [], []
    for level, grain, flush, hits in items:
        header = ItemHeader(0, grain, level, flush=flush)
        made, fired = clusterer.item(header, [ClusterHit(0, level, *hit) for hit in hits])
        candidates += made
        triggers += fired
    return candidates, triggers


def test_event_gives_one_candidate_at_its_peak():
    clusterer = Clusterer(cluster_config())
    items = []
    for grain in range(12):
        hits = []
        if grain in (3, 4):
            hits = [(20, grain, 2, 1, 500 + grain), (21, grain, 3, 1, 650 if grain == 4 else 400)]
        for level in range(3):
            items.append((level, grain, False, hits if level == 0 else []))
    candidates, triggers = feed(clusterer, items)
    assert len(candidates) == 1
    peak = candidates[0]
    assert (peak.sweep, peak.sample_time, peak.snr, peak.hits) == (21, 8 * 4 + 3, 650, 4)
    assert (peak.time_low, peak.time_high) == (8 * 3 + 2, 8 * 4 + 3)
    assert len(triggers) == 1 and triggers[0].snr == 650


def test_full_table_forces_oldest():
    clusterer = Clusterer(cluster_config())
    hits = [(row * 10, 0, 0, 0, 100) for row in range(SLOTS + 1)]
    candidates, _ = feed(clusterer, [(0, 0, False, hits)])
    assert len(candidates) == 1 and candidates[0].forced and candidates[0].sweep == 0


def test_flush_closes_everything():
    clusterer = Clusterer(cluster_config())
    feed(clusterer, [(0, 0, False, [(5, 0, 0, 0, 100), (40, 0, 0, 0, 120)])])
    candidates, _ = feed(clusterer, [(0, 1, True, [])])
    assert [candidate.flushed for candidate in candidates] == [True, True]
    assert [candidate.sweep for candidate in candidates] == [5, 40]


def test_descriptor_and_trigger_fields():
    config = cluster_config()
    clusterer = Clusterer(config)
    candidates, peaks = feed(clusterer, [(1, 7, False, [(30, 7, 1, 2, 700)]),
                                         (0, 8, True, [])])
    writer = CandidateWriter(config)
    writer.drop(candidates[0])
    writer.candidate(candidates[0])
    overflow, normal = writer.descriptors
    assert struct.unpack_from("<IB", overflow) == (0, 1) and struct.unpack_from("<I", overflow,
                                                                                   52) == (1,)
    assert overflow[5:52] == bytes(47) and overflow[56:] == bytes(8)
    fields = struct.unpack("<IBBHHBBIQIIQQII8x", normal)
    assert fields == (1, 0, 1, 0, 700, 2, 0b10, 60, 8 * 7 + 3, 60, 60, 59, 59, 1, 0)
    assert normal == descriptor(candidates[0], 1)

    record = writer.trigger(peaks[0])
    assert record.dump_start == 59 - 60 - 10 + (1 << 35)
    assert record.dump_length == 60 + 10 + 20 + 1
    assert writer.trigger(peaks[0]) is None
    assert writer.beam_counters[0]["CountTriggerHoldoff"] == 1


def test_unseen_levels_do_not_hold_back():
    clusterer = Clusterer(cluster_config(link_time=8))
    made, _ = clusterer.item(ItemHeader(0, 0, 0), [ClusterHit(0, 0, 9, 0, 1, 0, 300)])
    assert made == []
    made, _ = clusterer.item(ItemHeader(0, 1, 0), [])
    assert [(candidate.sweep, candidate.sample_time) for candidate in made] == [(9, 1)]


def test_slowest_level_sets_the_horizon():
    clusterer = Clusterer(cluster_config(link_time=8))
    clusterer.item(ItemHeader(0, 0, 1), [])
    clusterer.item(ItemHeader(0, 0, 0), [ClusterHit(0, 0, 9, 0, 1, 0, 300)])
    made, _ = clusterer.item(ItemHeader(0, 1, 0), [])
    assert made == []
    made, _ = clusterer.item(ItemHeader(0, 1, 1), [])
    assert len(made) == 1 and not made[0].forced and not made[0].flushed


def test_epoch_switch_drops_unconfigured_beams_first():
    four = cluster_config(beams=4)
    two = cluster_config(beams=2, link_time=1000)
    clusterer = Clusterer(four)
    for beam in (3, 2, 1):
        clusterer.item(ItemHeader(beam, 0, 0, epoch=0),
                       [ClusterHit(beam, 0, 10 * beam, 0, 0, 0, 200),
                        ClusterHit(beam, 0, 100 + beam, 0, 0, 0, 210)])
    made, _ = clusterer.item(ItemHeader(1, 1, 0, epoch=1, flush=True), [], two)
    assert [(candidate.beam, candidate.sweep, candidate.flushed, candidate.epoch)
            for candidate in made] == [(2, 20, True, 1), (2, 102, True, 1),
                                       (3, 30, True, 1), (3, 103, True, 1),
                                       (1, 10, True, 1), (1, 101, True, 1)]


def test_item_epoch_sets_links_and_threshold():
    clusterer = Clusterer(cluster_config())
    strict = cluster_config(link_sweep=0, trigger_threshold=100)
    _, fired = clusterer.item(ItemHeader(0, 0, 0, epoch=1),
                              [ClusterHit(0, 0, 10, 0, 0, 0, 150),
                               ClusterHit(0, 0, 12, 0, 0, 0, 160)], strict)
    assert len(fired) == 2
    made, _ = clusterer.item(ItemHeader(0, 5, 0, epoch=1, flush=True), [], strict)
    assert [candidate.hits for candidate in made] == [1, 1]


def test_equal_hits_of_two_levels_take_the_lower_level():
    clusterer = Clusterer(cluster_config())
    level1 = ClusterHit(0, 1, 10, 0, 0, 0, 400)
    level0 = ClusterHit(0, 0, 20, 0, 1, 1, 400)
    assert (level1.sweep, level1.time, level1.log_width) == (level0.sweep, level0.time,
                                                             level0.log_width)
    clusterer.item(ItemHeader(0, 0, 1), [level1])
    clusterer.item(ItemHeader(0, 0, 0), [level0])
    made, _ = clusterer.item(ItemHeader(0, 2, 0, flush=True), [])
    assert [(candidate.level, candidate.width, candidate.hits) for candidate in made] == [(0, 1, 2)]


def test_return_after_a_short_pause_waits_for_every_level():
    clusterer = Clusterer(cluster_config(link_time=1, link_sweep=0, link_width=0))
    for level in range(3):
        clusterer.item(ItemHeader(0, 0, level), [])
    clusterer.item(ItemHeader(0, 1, 0, flush=True), [])

    # Return at grain 5, where the flush item sets levels 1 and 2 to the end of grain 4
    made, _ = clusterer.item(ItemHeader(0, 5, 0, flush=True), [ClusterHit(0, 0, 20, 5, 0, 1, 300)])
    assert made == []
    assert clusterer.beams[0].progress == [8 * 5 + 7, 8 * 5 - 1, 8 * 5 - 1]
    made, _ = clusterer.item(ItemHeader(0, 5, 1), [ClusterHit(0, 1, 10, 5, 0, 0, 350)])
    assert made == []
    made, _ = clusterer.item(ItemHeader(0, 5, 2), [])
    assert [(candidate.level, candidate.hits) for candidate in made] == [(1, 2)]


def restart_after_pause(first, pause, leave):
    """Search beam 0 at grain first, stop, and restart pause grains later with a flush item.

    The beam stops with a header-only flush item at the next grain when leave is set, and
    with no item otherwise. The restart grain has an event of a level-0 hit and a level-1 hit
    one sample later. Returns the candidates made by each item from the restart on.
    """
    clusterer = Clusterer(cluster_config(link_time=1, link_sweep=0, link_width=0))
    for level in range(3):
        clusterer.item(ItemHeader(0, first, level), [])
    if leave:
        clusterer.item(ItemHeader(0, (first + 1) % (1 << 32), 0, flush=True), [])
    grain = (first + pause) % (1 << 32)
    made = [clusterer.item(ItemHeader(0, grain, 0, flush=True),
                           [ClusterHit(0, 0, 20, grain, 0, 1, 300)])[0],
            clusterer.item(ItemHeader(0, grain, 1), [ClusterHit(0, 1, 10, grain, 0, 0, 350)])[0],
            clusterer.item(ItemHeader(0, grain, 2), [])[0]]
    return [[(candidate.level, candidate.sample_time, candidate.hits) for candidate in step]
            for step in made]


def test_aged_progress_stops_at_the_flush_item():
    # Levels 1 and 2 stored their progress 2^31 + 5 grains before the restart
    grain = (1 << 31) + 5
    assert restart_after_pause(0, grain, leave=False) == [[], [], [(1, 8 * grain + 1, 2)]]


@pytest.mark.parametrize("leave", [False, True], ids=["no_items", "leave_flush"])
@pytest.mark.parametrize("first, pause", [
    (0, 4),
    (0, (1 << 31) - 1),
    (0, 1 << 31),
    (0, (1 << 32) - 3),
    ((1 << 32) - 3, (1 << 31) + 100),
    ((1 << 32) - 3, (1 << 31) - 2),
    ((1 << 31) + 7, 3),
])
def test_restart_waits_for_every_level_after_any_pause(first, pause, leave):
    grain = (first + pause) % (1 << 32)
    time = (8 * grain + 1) % (1 << 35)
    assert restart_after_pause(first, pause, leave) == [[], [], [(1, time, 2)]]


def test_unseen_levels_stay_unseen_at_a_flush():
    clusterer = Clusterer(cluster_config(link_time=1, link_sweep=0, link_width=0))
    clusterer.item(ItemHeader(0, 2, 0), [])
    made, _ = clusterer.item(ItemHeader(0, 3, 0, flush=True), [ClusterHit(0, 0, 20, 3, 0, 0, 300)])
    assert clusterer.beams[0].progress == [8 * 3 + 7, None, None]
    assert [(candidate.sample_time, candidate.flushed) for candidate in made] == [(24, False)]


def test_cluster_across_the_time_wrap():
    clusterer = Clusterer(cluster_config(link_time=8, link_sweep=2, link_width=0))
    last = (1 << 32) - 1
    for grain in (last - 1, last, 0, 1):
        clusterer.item(ItemHeader(0, grain, 0), [ClusterHit(0, 0, 30, grain, 4, 0, 300 + grain % 7)])
    made = []
    for grain in range(2, 5):
        made += clusterer.item(ItemHeader(0, grain, 0), [])[0]
    assert len(made) == 1
    candidate = made[0]
    assert candidate.hits == 4
    assert (candidate.time_low, candidate.time_high) == ((1 << 35) - 12, 12)


def test_trigger_event_carries_the_cluster():
    clusterer = Clusterer(cluster_config(trigger_threshold=500))
    _, fired = clusterer.item(ItemHeader(0, 3, 0, epoch=2),
                              [ClusterHit(0, 0, 10, 3, 1, 0, 300), ClusterHit(0, 0, 11, 3, 2, 0, 520),
                               ClusterHit(0, 0, 12, 3, 3, 0, 700)])
    assert len(fired) == 1
    event = fired[0]
    assert (event.sweep, event.snr, event.hits, event.epoch) == (11, 520, 2, 2)
    assert (event.sweep_low, event.sweep_high, event.time_low, event.time_high) == (10, 11, 25, 26)
    assert not event.forced and not event.flushed


def test_holdoff_across_the_time_wrap():
    config = cluster_config(trigger_holdoff=100)
    writer = CandidateWriter(config)
    clusterer = Clusterer(config)
    last = (1 << 32) - 1
    _, before = clusterer.item(ItemHeader(0, last - 5, 0), [ClusterHit(0, 0, 5, last - 5, 0, 0, 900)])
    _, inside = clusterer.item(ItemHeader(0, last, 0), [ClusterHit(0, 0, 60, last, 0, 0, 900)])
    _, after = clusterer.item(ItemHeader(0, 20, 0), [ClusterHit(0, 0, 90, 20, 0, 0, 900)])
    assert writer.trigger(before[0]) is not None
    assert writer.trigger(inside[0]) is None
    assert writer.trigger(after[0]) is not None


def trigger_event(beam, sample_time, sweep=20):
    return Candidate(beam, 0, 0, sweep, sample_time % (1 << 35), 1, 900, sweep, sweep,
                     sample_time % (1 << 35), sample_time % (1 << 35), 1)


def test_holdoff_pair_across_the_time_wrap():
    config = cluster_config(trigger_holdoff=30, dump_pre=400)
    writer = CandidateWriter(config)
    clusterer = Clusterer(config)

    # Fire at sample times 2^35 - 35 and 316, 351 samples apart across the wrap
    _, before = clusterer.item(ItemHeader(0, (1 << 32) - 5, 0),
                               [ClusterHit(0, 0, 12, (1 << 32) - 5, 5, 0, 900)])
    _, after = clusterer.item(ItemHeader(0, 39, 0), [ClusterHit(0, 0, 40, 39, 4, 0, 900)])
    assert [event.sample_time for event in before + after] == [(1 << 35) - 35, 316]
    first = writer.trigger(before[0])
    second = writer.trigger(after[0])
    assert first is not None and second is not None
    assert (first.dump_start, first.dump_length) == ((1 << 35) - 447, 433)
    assert (second.dump_start, second.dump_length) == ((1 << 35) - 124, 461)
    assert writer.beam_counters[0]["CountTriggers"] == 2
    assert writer.beam_counters[0]["CountTriggerHoldoff"] == 0


def test_holdoff_inside_the_wrapped_end():
    writer = CandidateWriter(cluster_config(trigger_holdoff=30))
    wrap = 1 << 35

    # End of the hold-off wraps to 20, and the beam's other triggers meet it
    outcomes = [(0, wrap - 10, True), (0, wrap - 1, False), (0, 0, False), (0, 19, False),
                (1, 5, True), (0, 20, True), (0, 49, False), (0, 50, True)]
    for beam, time, sent in outcomes:
        assert (writer.trigger(trigger_event(beam, time)) is not None) == sent, (beam, time)
    assert writer.beam_counters[0]["CountTriggerHoldoff"] == 4
    assert writer.beam_counters[0]["CountTriggers"] == 3
    assert "CountTriggerHoldoff" not in writer.beam_counters[1]

    # End of the hold-off wraps to 29, and later triggers pass
    outcomes = [(2, wrap - 1, True), (2, 28, False), (2, 29, True), (2, 1000, True),
                (2, 1 << 33, True)]
    for beam, time, sent in outcomes:
        assert (writer.trigger(trigger_event(beam, time)) is not None) == sent, (beam, time)
    assert writer.beam_counters[2]["CountTriggerHoldoff"] == 1


def sent_outcomes(writer, outcomes):
    """Feed (beam, sample time, sent) triggers and check which ones are sent."""
    for beam, time, sent in outcomes:
        assert (writer.trigger(trigger_event(beam, time)) is not None) == sent, (beam, time)


def test_holdoff_compares_with_its_end():
    writer = CandidateWriter(cluster_config(trigger_holdoff=30))
    wrap = 1 << 35
    window = 1 << 17

    # Hold a trigger that the end leads by 1 to 2^17 samples, on either side of the last trigger
    sent_outcomes(writer, [(0, 0, True), (0, 30 - window + wrap, False), (0, 29, False),
                           (0, 30, True)])
    sent_outcomes(writer, [(1, 0, True), (1, 29 - window + wrap, True)])

    # Send a trigger half the wrap from the end, whichever way the difference reads
    sent_outcomes(writer, [(2, 0, True), (2, (1 << 34) + 10, True), (3, 0, True),
                           (3, (1 << 34) + 40, True)])
    assert [writer.beam_counters[beam]["CountTriggerHoldoff"] for beam in range(4)] == \
        [2, 0, 0, 0]


def test_holdoff_lapses_after_two_jumps():
    writer = CandidateWriter(cluster_config(trigger_holdoff=30))

    # Trigger at 33,118, then search two heads about 2^33 samples apart
    writer.progress(8 * 4139)
    assert writer.trigger(trigger_event(0, 33_118)) is not None
    for first, last in ((1_073_747_255, 1_073_747_266), (2_147_492_861, 2_147_492_904)):
        for grain in range(first, last + 1):
            writer.progress(8 * grain)

    # Send the trigger 2^34 + 40,935 samples after the first
    assert writer.trigger(trigger_event(0, 17_179_943_237)) is not None
    assert writer.beam_counters[0]["CountTriggers"] == 2
    assert writer.beam_counters[0]["CountTriggerHoldoff"] == 0


def test_holdoff_lapses_after_a_whole_wrap():
    writer = CandidateWriter(cluster_config(trigger_holdoff=30))
    wrap = 1 << 35

    # Trigger beam 0 at 1,000, so its end lies at 1,030
    writer.progress(1_000)
    assert writer.trigger(trigger_event(0, 1_000)) is not None

    # Carry the search once around the wrap, back to 5 samples before the end
    for time in range(1_000, wrap + 1_025, 1 << 15):
        writer.progress(time)
    writer.progress(wrap + 1_024)
    assert writer.trigger(trigger_event(0, wrap + 1_025)) is not None
    assert "CountTriggerHoldoff" not in writer.beam_counters[0]


def test_holdoff_end_drop_bounds():
    end = 5_000 + 30
    behind = 1 << 16
    ahead = 1 << 18

    # Pass the end by less than 2^16 or fall back by up to 2^18, then meet a trigger before it
    for move, dropped in ((end + behind - 1, False), (end + behind, True),
                          ((end - ahead) % (1 << 35), False),
                          ((end - ahead - 1) % (1 << 35), True)):
        writer = CandidateWriter(cluster_config(trigger_holdoff=30))
        writer.progress(5_000)
        assert writer.trigger(trigger_event(0, 5_000)) is not None
        writer.progress(move)
        writer.progress(end - 8)
        sent = writer.trigger(trigger_event(0, end - 6)) is not None
        assert sent == dropped, (move, dropped)


def test_lost_slot_gives_no_candidate():
    clusterer = Clusterer(cluster_config(trigger_threshold=500))
    _, fired = clusterer.item(ItemHeader(0, 0, 0), [ClusterHit(0, 0, 10, 0, 7, 0, 600)])
    assert len(fired) == 1
    assert clusterer.lose(0, 0).peak.sweep == 10
    _, fired = clusterer.item(ItemHeader(0, 1, 0), [ClusterHit(0, 0, 10, 1, 0, 0, 550)])
    assert len(fired) == 1 and fired[0].hits == 1
    made, _ = clusterer.item(ItemHeader(0, 3, 0, flush=True), [])
    assert [(candidate.sample_time, candidate.hits) for candidate in made] == [(8, 1)]

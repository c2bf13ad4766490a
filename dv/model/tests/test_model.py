"""Top-level model self-checks"""

import numpy as np

from nspmodel import Config, Model
from nspmodel.dedisperse import Pulse, inject
from nspmodel.packets import packet_stream, shuffle_within
from nspmodel.plan import unroll_tracks
from nspmodel.tracks import row_counts


def noise_power(rng, beams, channels, samples):
    return np.round(rng.normal(2000, 60, size=(beams, channels, samples))).astype(np.int64)


def model_config(**changes):
    settings = dict(beams=2, channels=128, delay=64, span=8, clip_threshold=120, mean_shift=3,
                    spread_shift=3, spread_low=0, spread_high=65535, excision_limit=8,
                    mask_hold=2)
    settings.update(changes)
    return Config(**settings)


def test_row_stream_shape_and_order():
    rng = np.random.default_rng(1)
    config = model_config(span=16)
    spans = 20
    power = noise_power(rng, 2, 128, spans * 16)
    results = Model(config).run(packet_stream(config, power))

    # Check headers follow the work order of every span
    headers = [beat.header for beat in results.row_beats if beat.is_header]
    expected = [(level, beam, 2 * span + offset) for span in range(spans) for beam in range(2)
                for offset in range(2) for level in range(3)]
    assert [(header.level, header.beam, header.grain) for header in headers] == expected

    # Check each item's rows, their order and the last flag
    index = 0
    beats = results.row_beats
    for header in headers:
        assert beats[index].is_header and not beats[index].last
        first = 0 if header.level == 0 else 32
        rows = beats[index + 1:index + 1 + 64 - first]
        assert [beat.row for beat in rows] == list(range(first, 64))
        assert [beat.last for beat in rows] == [False] * (63 - first) + [True]
        samples = 8 >> header.level
        assert all(beat.sample[samples:] == [0] * (8 - samples) for beat in rows)
        index += 1 + len(rows)
    assert index == len(beats)

    # Check flush marks the first item at the prime start only
    assert [header.flush for header in headers] == [header.grain == 0 and header.level == 0
                                                     for header in headers]
    states = {header.grain: header.state for header in headers}
    assert states[0] == "prime" and states[31] == "prime" and states[32] == "run"


def test_rows_are_track_sums_of_cleaned_samples():
    rng = np.random.default_rng(2)
    config = model_config(beams=2, channels=512, delay=64, span=8)
    grains = 24
    power = noise_power(rng, 2, 512, grains * 8)
    packets = shuffle_within(packet_stream(config, power), 16, rng)
    packets = [packet for index, packet in enumerate(packets) if index % 37 != 5]
    model = Model(config)
    results = model.run(packets)

    for beam in range(2):
        values = np.concatenate([entry[2] for entry in results.cleaned if entry[0] == beam], axis=1)
        weights = np.concatenate([entry[3] for entry in results.cleaned if entry[0] == beam],
                                 axis=1)
        for level in range(3):
            samples = 8 >> level
            level_values = values.reshape(512, -1, 1 << level).sum(axis=2)
            item_counts = weights.reshape(512, grains, 8).sum(axis=2)
            offsets = unroll_tracks(model.plan)
            expected_counts = row_counts(model.plan, item_counts, samples)
            first = 0 if level == 0 else 32
            beats = iter(results.row_beats)
            got_rows = np.zeros((64, grains * samples), dtype=np.int64)
            got_counts = np.zeros((64, grains), dtype=np.int64)
            for beat in beats:
                if beat.is_header and beat.header.beam == beam and beat.header.level == level:
                    grain = beat.header.grain
                    for _ in range(first, 64):
                        row = next(beats)
                        got_rows[row.row, grain * samples:(grain + 1) * samples] = row.sample[
                            :samples]
                        got_counts[row.row, grain] = row.count
            channel = np.arange(512)[None, :]
            for dt in range(first, 64):
                source = np.arange(grains * samples)[:, None] - offsets[dt][None, :]
                taken = np.where(source >= 0, level_values[channel, np.maximum(source, 0)], 0)
                assert np.array_equal(got_rows[dt], taken.sum(axis=1))
                assert np.array_equal(got_counts[dt], expected_counts[dt])
    print(f"{len(results.row_beats)} row-stream beats match direct track sums")


def test_sample_accounting_through_cleaning():
    rng = np.random.default_rng(3)
    config = model_config(beams=2, channels=512, delay=64, span=8, clip_threshold=64)
    grains = 16
    power = noise_power(rng, 2, 512, grains * 8)
    power[1, 100:140, 40:48] += 3000
    packets = shuffle_within(packet_stream(config, power), 16, rng)
    packets = [packet for index, packet in enumerate(packets) if index % 29 != 3]
    results = Model(config).run(packets)
    for beam in range(2):
        counters = results.counters[beam]
        weights = sum(int(entry[3].sum()) for entry in results.cleaned if entry[0] == beam)
        flagged = sum(counters[name] for name in ("CountFlaggedGap", "CountFlaggedReject",
                                                  "CountFlaggedShort", "CountFlaggedOff",
                                                  "CountFlaggedQuar"))
        assert results.passed[beam] == weights + counters["CountExcised"] + counters[
            "CountMasked"]
        assert results.passed[beam] + flagged == grains * 8 * 512
        print(f"beam {beam}: {dict(counters)}")


def test_row_beat_packing():
    from nspmodel.streams import ItemHeader, RowBeat, pack_row_beat

    # Count the reduced build's row_beat_t: 1 + 74 + 10 + 10 + 128 + 18 + 1 bits
    header = RowBeat(True, ItemHeader(3, 0x12345678, 2, 1, "rejoin", 7, True))
    word = pack_row_beat(header)
    assert word >> 241 == 1 and word < 1 << 242
    header_bits = (word >> (10 + 10 + 128 + 18 + 1)) & ((1 << 74) - 1)
    assert header_bits == (((((3 << 32 | 0x12345678) << 2 | 2) << 2 | 1) << 3 | 4) << 32 | 7) << 1 | 1
    row = RowBeat(False, None, 0, 513, [-1, 2, 0, 0, 0, 0, 0, 0], 70000, True)
    word = pack_row_beat(row)
    assert word & 1 == 1
    assert (word >> 1) & ((1 << 18) - 1) == 70000
    assert (word >> 19) & 0xFFFF == 0xFFFF and (word >> 35) & 0xFFFF == 2
    assert (word >> (19 + 128)) & 0x3FF == 513
    full = pack_row_beat(row, "full")
    assert (full >> (19 + 128)) & 0xFFF == 513 and full < 1 << (1 + 80 + 14 + 12 + 128 + 18 + 1)


def test_other_beams_unaffected_by_errors():
    rng = np.random.default_rng(4)
    config = model_config(beams=2, channels=512, delay=64, span=8, cand_threshold=6 * 64,
                          noise_var_seed=256 << 16, min_count=100)
    grains = 40
    power = noise_power(rng, 2, 512, grains * 8)
    packets = packet_stream(config, power)
    clean = Model(config).run(packets)

    # Lose, corrupt and duplicate packets of beam 1 only
    damaged = []
    for index, packet in enumerate(packets):
        if packet.beam == 1 and index % 5 == 0:
            continue
        if packet.beam == 1 and index % 7 == 0:
            packet = packet.copy()
            packet.beats[2] ^= 1
        damaged.append(packet)
        if packet.beam == 1 and index % 11 == 0:
            damaged.append(packet)
    hurt = Model(config).run(damaged)

    def beam_beats(results, beam):
        beats, current = [], None
        for beat in results.row_beats:
            if beat.is_header:
                current = beat.header.beam
            if current == beam:
                beats.append(beat)
        return beats

    assert beam_beats(clean, 0) == beam_beats(hurt, 0)
    assert beam_beats(clean, 1) != beam_beats(hurt, 1)
    assert [hit for hit in clean.hits if hit[0].beam == 0] == [
        hit for hit in hurt.hits if hit[0].beam == 0]
    assert hurt.counters[1]["CountFlaggedGap"] > 0 and hurt.counters[0]["CountFlaggedGap"] == 0


def test_disabled_beam_has_no_items():
    rng = np.random.default_rng(5)
    config = model_config(beams=2, channels=512, delay=64, span=8, enabled=(0,))
    power = noise_power(rng, 2, 512, 8 * 6)
    packets = [packet for packet in packet_stream(config, power) if packet.beam == 0]
    results = Model(config).run(packets)
    headers = [beat.header for beat in results.row_beats if beat.is_header]
    assert {header.beam for header in headers} == {0}
    assert len(headers) == 3 * 5
    assert results.counters[1]["CountFlaggedGap"] == 5 * 8 * 512
    assert not any(event.kind == "ErrGap" for event in results.events)


def test_quarantine_and_rejoin():
    rng = np.random.default_rng(6)
    config = model_config(beams=2, channels=512, delay=64, span=8, cand_threshold=5 * 64,
                          noise_var_seed=256 << 16, noise_shift=8, min_count=100,
                          link_sweep=64, link_time=64, link_width=8)
    grains = 60
    power = noise_power(rng, 2, 512, grains * 8)
    power[1], _ = inject(rng, 512, grains * 8, Pulse(40, 8, 108, 25.0), config.top_frequency,
                         config.bottom_frequency)
    packets = packet_stream(config, power)
    baseline = Model(config).run(packets)
    model = Model(config, state_changes={14: {1: "quarantine"}, 30: {1: "rejoin"}})
    results = model.run(packets)

    # Check beam 1's items stop with one flush item and restart at the rejoin
    headers = [beat.header for beat in results.row_beats if beat.is_header and beat.header.beam == 1]
    flushes = [beat for beat in results.row_beats if beat.is_header and beat.last]
    assert [(beat.header.beam, beat.header.grain, beat.header.state) for beat in flushes] == [
        (1, 14, "quarantine")]
    grains_seen = sorted({header.grain for header in headers})
    assert grains_seen == list(range(14)) + [14] + list(range(30, 60))
    rejoin = [header for header in headers if header.grain == 30 and header.level == 0][0]
    assert rejoin.flush and rejoin.state == "rejoin" and rejoin.prime_start == 30
    assert model.beam_state(1, 62) == "run" and model.beam_state(1, 61) == "rejoin"
    assert model.beam_state(1, 29) == "quarantine"

    # Check the open clusters closed as flushed and beam 0 did not notice
    assert any(candidate.flushed and candidate.beam == 1 for candidate in results.candidates)
    assert results.counters[1]["CountFlaggedQuar"] == 16 * 8 * 512
    beam_zero = [candidate for candidate in results.candidates if candidate.beam == 0]
    assert beam_zero == [candidate for candidate in baseline.candidates if candidate.beam == 0]


def test_prime_start_follows_long_search():
    """After 2^30 grains of search the prime start follows the span's first grain 2^30 behind."""
    follow = 1 << 30
    config = model_config(beams=2, span=16)
    model = Model(config, prime_start=100, state_changes={200: {1: "quarantine"}})
    print("checking prime starts of a searching and a quarantined beam")
    assert model.prime_start(0, 100 + follow - 2) == 100
    assert model.prime_start(0, 100 + follow) == 100
    assert model.prime_start(0, 100 + follow + 3) == 102
    assert model.prime_start(0, 100 + 2 * follow + 1) == 100 + follow
    assert model.prime_start(0, (1 << 32) + 7) == (1 << 32) + 6 - follow
    assert model.beam_state(0, 100 + 2 * follow + 1) == "run"
    assert model.prime_start(1, 100 + 2 * follow) == 100

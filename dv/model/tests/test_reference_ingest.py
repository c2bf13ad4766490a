"""Ingest self-checks"""

from collections import Counter

import numpy as np
import pytest

from nspmodel.config import Config
from nspmodel.ingest import Ingest
from nspmodel.packets import build_packet, global_index, packet_crc, packet_stream

DROP_COUNTERS = ("CountDuplicate", "CountLate", "CountCrcFail", "CountHeaderFail")


def impaired_arrivals(config, power, rng, loss=0.04, duplicate=0.03, late=0.02, corrupt=0.03,
                      short=0.05):
    """Build packets in global order, impair them and return (arrivals, fate, shorts).

    Every packet lands within 16 places of its own. A late packet moves 28
    places back instead, so its tile is released as a gap first.
    """
    spans = power.shape[2] // config.span
    shorts = {}
    for sequence in range(spans):
        for beam in range(config.beams):
            for group in range(config.groups):
                if rng.random() < short:
                    shorts[(sequence, beam, group)] = int(rng.integers(1, config.span))
    packets = packet_stream(config, power, samples=shorts)
    fate = {}
    keyed = []
    for index, packet in enumerate(packets):
        draw = rng.random()
        if draw < loss:
            fate[index] = "lost"
            continue
        draw -= loss
        if draw < corrupt:
            fate[index] = "corrupt"
            bad = packet.copy()
            bad.beats[1] ^= 1 << int(rng.integers(0, 256))
            keyed.append((index + rng.uniform(0, 15), bad))
            continue
        draw -= corrupt
        if draw < late and index < len(packets) - 60:
            fate[index] = "late"
            keyed.append((index + 28.5, packet))
            continue
        draw -= late
        fate[index] = "good"
        keyed.append((index + rng.uniform(0, 15), packet))
        if draw < duplicate:
            fate[index] = "duplicate"
            keyed.append((index + rng.uniform(0, 15), packet))
    keyed.sort(key=lambda pair: pair[0])
    return [packet for _, packet in keyed], fate, shorts


@pytest.mark.parametrize("seed", [1, 2, 3])
@pytest.mark.parametrize("beams,channels,span", [(2, 512, 8), (4, 256, 16), (1, 1024, 32)])
def test_accounting_invariant(seed, beams, channels, span):
    rng = np.random.default_rng(seed)
    config = Config(beams=beams, channels=channels, delay=64, span=span)
    spans = 12
    power = rng.integers(0, 1 << 16, size=(beams, channels, spans * span))
    arrivals, fate, shorts = impaired_arrivals(config, power, rng)
    ingest = Ingest(config)
    for packet in arrivals:
        ingest.accept(packet)
    ingest.input_stopped()

    # Check reordering within 16 never looks like a sequence jump
    assert not any(event.kind == "ErrSeqJump" for event in ingest.events)

    # Check tiles leave once each, in global order
    indices = [tile.index for tile in ingest.released]
    assert indices == list(range(len(indices)))
    stored_last = max(index for index, kind in fate.items() if kind in ("good", "duplicate"))
    assert len(indices) >= stored_last + 1

    # Check every channel-sample is passed on or counted with one cause
    for beam in range(beams):
        counters = ingest.counters[beam]
        tiles = [tile for tile in ingest.released if tile.beam == beam]
        passed = sum(int(tile.present.sum()) for tile in tiles) * 32
        assert 32 * span * len(tiles) == (32 * span * counters["CountReceived"]
                                          + counters["CountFlaggedGap"]
                                          + counters["CountFlaggedReject"])
        assert 32 * span * counters["CountReceived"] == (passed + counters["CountFlaggedShort"]
                                                         + counters["CountFlaggedOff"]
                                                         + counters["CountFlaggedQuar"])
        assert ingest.passed[beam] == passed

    # Check every packet is stored or counted as dropped exactly once
    dropped = sum(ingest.counters[beam][name] for beam in range(beams) for name in DROP_COUNTERS)
    assert ingest.stored + dropped == len(arrivals)

    # Check each tile against what happened to its packet
    outcome = Counter()
    gap_events = {(event.beam, event.grain, event.detail) for event in ingest.events
                  if event.kind == "ErrGap"}
    for tile in ingest.released:
        kind = fate[tile.index]
        samples = shorts.get((tile.sequence, tile.beam, tile.group), span)
        logged = (tile.beam, tile.sequence * span // 8, tile.group) in gap_events
        if kind in ("good", "duplicate"):
            assert np.all(tile.present[:samples]) and not np.any(tile.present[samples:])
            first = tile.group * 32
            expected = power[tile.beam, first:first + 32,
                             tile.sequence * span:tile.sequence * span + samples].T
            assert np.array_equal(tile.power[:samples], expected)
            assert np.all(tile.power[samples:] == 0)
            assert not logged
        else:
            assert not np.any(tile.present) and np.all(tile.power == 0)
            assert logged or kind == "corrupt"
        outcome[kind] += 1

    # Check the drop counters against the impairments
    total = Counter()
    for beam in range(beams):
        total.update(ingest.counters[beam])
    assert total["CountLate"] == outcome["late"]
    assert total["CountDuplicate"] == outcome["duplicate"]
    assert total["CountCrcFail"] == outcome["corrupt"]
    assert total["CountHeaderFail"] == 0
    assert total["CountReceived"] == ingest.stored
    assert total["CountFlaggedGap"] + total["CountFlaggedReject"] == 32 * span * (
        outcome["lost"] + outcome["late"] + outcome["corrupt"])
    assert total["CountFlaggedShort"] == 32 * sum(span - samples for key, samples in shorts.items()
                                                  if fate[(key[0] * beams + key[1]) * config.groups
                                                          + key[2]] in ("good", "duplicate"))
    print(f"seed {seed}, {beams} x {channels}, span {span}: {dict(outcome)}")


def test_rejections_and_details():
    config = Config(beams=2, channels=512, delay=64, span=8)
    power = np.ones((2, 512, 16), dtype=np.int64)
    packets = packet_stream(config, power)

    # Break the format code, the beam and the length, each under a valid CRC
    bad_format = packets[1].copy()
    bad_format.beats[0] ^= 0x01
    bad_format.beats[-1] = packet_crc(bad_format.beats[:-1])
    bad_beam = build_packet(2, 0, 0, np.ones((8, 32), dtype=np.int64))
    bad_length = packets[2].copy()
    bad_length.beats = bad_length.beats[:-3] + [packet_crc(bad_length.beats[:-3])]
    bad_crc = packets[3].copy()
    bad_crc.beats[-1] ^= 1
    arrivals = [packets[0], bad_format, bad_beam, bad_length, bad_crc] + packets[4:]

    ingest = Ingest(config)
    for packet in arrivals:
        ingest.accept(packet)
    ingest.input_stopped()
    kinds = [(event.kind, event.beam, event.detail) for event in ingest.events]
    assert kinds == [("ErrHeader", 0, 0x1), ("ErrHeader", 0, 0x8004), ("ErrLength", 0, 16),
                     ("ErrCrc", 0, 0)]
    assert ingest.counters[0]["CountHeaderFail"] == 3
    assert ingest.counters[0]["CountCrcFail"] == 1

    # Check that a bad format code leaves the packet in range, so it marks its slot as the
    # length and CRC failures do
    assert [bool(tile.present[0]) for tile in ingest.released[:5]] == [True, False, False, False,
                                                                       True]
    assert ingest.counters[0]["CountFlaggedGap"] == 0
    assert ingest.counters[0]["CountFlaggedReject"] == 768
    assert ingest.counters[1]["CountReceived"] == 32


def test_beam_states_and_short_packets():
    config = Config(beams=2, channels=64, delay=64, span=16)
    power = np.ones((2, 64, 32), dtype=np.int64)
    shorts = {(0, 0, 0): 5, (0, 1, 1): 9}
    packets = packet_stream(config, power, samples=shorts)
    ingest = Ingest(config, {0: "off", 1: "quarantine"})
    for packet in packets[:-1]:
        ingest.accept(packet)
    ingest.input_stopped()
    zero = ingest.counters[0]
    one = ingest.counters[1]
    assert zero["CountFlaggedShort"] == 11 * 32 and one["CountFlaggedShort"] == 7 * 32
    assert zero["CountFlaggedOff"] == (4 * 16 - 11) * 32 and zero["CountDroppedOff"] == 4
    assert one["CountFlaggedQuar"] == (3 * 16 - 7) * 32
    assert one["CountFlaggedGap"] == 0 and len(ingest.released) == 7
    assert zero["CountReceived"] == 4 and one["CountReceived"] == 3
    assert ingest.passed[0] == ingest.passed[1] == 0
    assert not any(event.kind == "ErrGap" for event in ingest.events)


def test_duplicate_below_head_and_late():
    config = Config(beams=1, channels=1024, delay=64, span=8)
    packets = packet_stream(config, np.ones((1, 1024, 16), dtype=np.int64))
    ingest = Ingest(config)
    for packet in packets[1:18]:
        ingest.accept(packet)

    # Check the head passed index 0 empty and indices 1 to 17 full
    assert ingest.head == 18
    for index in (2, 17):
        ingest.accept(packets[index])
    assert ingest.counters[0]["CountDuplicate"] == 2
    for index in (0, 1):
        ingest.accept(packets[index])
    assert ingest.counters[0]["CountLate"] == 2


def test_sequence_jump_needs_second_beam():
    config = Config(beams=2, channels=256, delay=64, span=8)
    packets = packet_stream(config, np.ones((2, 256, 8 * 12), dtype=np.int64))
    round_size = 16
    ingest = Ingest(config)
    for packet in packets[:20]:
        ingest.accept(packet)

    # Reject a lone jump, replace it from the same beam, keep it over a normal packet
    assert not ingest.accept(packets[8 * round_size + 3])
    assert not ingest.accept(packets[6 * round_size + 2])
    assert ingest.jump == (0, 6 * round_size + 2)
    assert ingest.accept(packets[20])
    assert ingest.jump is not None

    # Confirm from beam 1 and restart at the round of the lower index
    assert ingest.accept(packets[6 * round_size + 9])
    assert ingest.resyncs == [6]
    assert ingest.head == 6 * round_size
    details = [event.detail for event in ingest.events if event.kind == "ErrSeqJump"]
    assert details == [0, 0, 1]
    assert ingest.counters[0]["CountHeaderFail"] == 2
    released = [tile.index for tile in ingest.released]
    assert released == list(range(21 + 16))
    assert all(not tile.present.any() for tile in ingest.released[21:])

    # Check a single beam jumps at once
    single = Config(beams=1, channels=1024, delay=64, span=8)
    packets = packet_stream(single, np.ones((1, 1024, 8 * 20), dtype=np.int64))
    ingest = Ingest(single)
    for packet in packets[:4] + packets[32 * 10 + 1:]:
        ingest.accept(packet)
    assert ingest.counters[0]["CountHeaderFail"] == 0
    assert ingest.resyncs == [10]
    assert ingest.stored == 4 + len(packets) - 321


def test_sequence_wrap():
    config = Config(beams=1, channels=64, delay=64, span=8)
    ones = np.ones((8, 32), dtype=np.int64)
    first = (1 << 32) - 4
    ingest = Ingest(config)
    for sequence in range(first, first + 8):
        for group in range(2):
            assert ingest.accept(build_packet(0, 32 * group, sequence % (1 << 32), ones))

    # Check that only the first packet jumps and the order runs on past 2^32
    jumps = [event for event in ingest.events if event.kind == "ErrSeqJump"]
    assert [(event.grain, event.detail) for event in jumps] == [(first, 1)]
    assert ingest.resyncs == [first]
    stored = [tile.sequence for tile in ingest.released if tile.present.any()]
    assert stored == [sequence for sequence in range(first, first + 8) for _ in range(2)]
    assert ingest.counters[0]["CountReceived"] == 16


@pytest.mark.parametrize("behind", [True, False])
@pytest.mark.parametrize("moved", [63, 64])
def test_jump_record_ages(moved, behind):
    """A jump record confirms a jump of the other beam only until the head has moved 2J places
    since the record was made, whether the record lies behind the head or ahead of it."""
    config = Config(beams=2, channels=64, delay=64, span=8)
    ones = np.ones((8, 32), dtype=np.int64)
    order = [(beam, group, sequence) for sequence in range(200) for beam in range(2)
             for group in range(2)]
    ingest = Ingest(config)

    def send(beam, group, sequence):
        return ingest.accept(build_packet(beam, 32 * group, sequence, ones))

    # Run 100 rounds, record a jump of beam 0 and move the head on
    for fields in order[:400]:
        assert send(*fields)
    jump = 10 if behind else 180
    assert not send(0, 0, jump)
    made = ingest.head
    for fields in order[400:400 + moved]:
        assert send(*fields)
    assert ingest.head - made == moved

    # Send beam 1 at the recorded round
    send(1, 0, jump)
    if moved < 2 * ingest.jump_distance:
        assert ingest.resyncs == [jump]
        assert [event.detail for event in ingest.events if event.kind == "ErrSeqJump"] == [0, 1]
    else:
        assert ingest.resyncs == []
        assert ingest.jump == (1, global_index(config, jump, 1, 0))
        assert [event.detail for event in ingest.events if event.kind == "ErrSeqJump"] == [0, 0]
    print(f"record {'behind' if behind else 'ahead'}, head moved {moved}: "
          f"resyncs {ingest.resyncs}")


def test_jump_of_every_beam():
    """Old packets that arrive after the first jump packet move the head 31 places, and the
    other beam's jump packet still confirms the jump of both beams."""
    config = Config(beams=2, channels=64, delay=64, span=8)
    ones = np.ones((8, 32), dtype=np.int64)
    old = [build_packet(beam, 32 * group, sequence, ones) for sequence in range(12)
           for beam in range(2) for group in range(2)]
    jump = 70000
    new = [build_packet(beam, 32 * group, jump, ones) for beam in range(2) for group in range(2)]
    end = len(old)
    lost = end - 31
    ingest = Ingest(config)
    for packet in old[:lost] + old[lost + 1:end - 15]:
        assert ingest.accept(packet)
    assert ingest.head == lost
    assert not ingest.accept(new[1])
    for packet in old[end - 15:]:
        assert ingest.accept(packet)
    assert ingest.head == end
    for packet in (new[2], new[0], new[3]):
        assert ingest.accept(packet)
    assert ingest.resyncs == [jump]
    assert ingest.stored == end - 1 + 3
    print(f"head moved {end - lost} places after the record, resyncs {ingest.resyncs}")

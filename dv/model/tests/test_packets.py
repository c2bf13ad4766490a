"""Packet format self-checks"""

import numpy as np

from nspmodel.config import Config
from nspmodel.packets import (build_packet, global_index, index_fields, packet_crc,
                              packet_stream, parse_packet, shuffle_within)


def bitwise_crc32(data):
    """Reflected CRC-32 with polynomial 0x04C11DB7, computed bit by bit."""
    crc = 0xFFFFFFFF
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = (crc >> 1) ^ (0xEDB88320 if crc & 1 else 0)
    return crc ^ 0xFFFFFFFF


def test_crc_is_ieee():
    assert bitwise_crc32(b"123456789") == 0xCBF43926
    rng = np.random.default_rng(1)
    beats = [int(rng.integers(0, 1 << 62)) << 190 | 0x4E for _ in range(5)]
    data = b"".join(beat.to_bytes(32, "little") for beat in beats)
    assert packet_crc(beats) == bitwise_crc32(data)


def test_field_positions():
    power = np.arange(3 * 32).reshape(3, 32) + 0x100
    packet = build_packet(5, 96, 0x12345678, power)
    assert len(packet.beats) == 2 * 3 + 2
    header = packet.beats[0]
    assert header & 0xFF == 0x4E
    assert (header >> 8) & 0xFF == 3
    assert (header >> 16) & 0xFFFF == 5
    assert (header >> 32) & 0xFFFF == 96
    assert (header >> 48) & 0xFFFFFFFF == 0x12345678
    assert header >> 80 == 0

    # Check sample 1, channel 17 sits in beat 4 at bits 31:16
    assert (packet.beats[4] >> 16) & 0xFFFF == power[1, 17]
    assert packet.beats[-1] >> 32 == 0

    parsed = parse_packet(packet.beats)
    assert parsed.crc_ok and parsed.length_ok
    assert np.array_equal(parsed.power, power)


def test_corruption_is_detected():
    packet = build_packet(0, 0, 7, np.ones((8, 32), dtype=np.int64))
    for beat in range(len(packet.beats) - 1):
        for bit in (0, 77, 255):
            beats = list(packet.beats)
            beats[beat] ^= 1 << bit
            assert not parse_packet(beats).crc_ok


def test_global_order():
    config = Config(beams=4, channels=128, delay=64)
    indices = [global_index(config, sequence, beam, group)
               for sequence in range(3) for beam in range(4) for group in range(4)]
    assert indices == list(range(48))
    assert index_fields(config, 29) == (1, 3, 1)

    power = np.zeros((4, 128, 16), dtype=np.int64)
    packets = packet_stream(config, power)
    assert [(packet.sequence, packet.beam, packet.first_channel) for packet in packets[:5]] == [
        (0, 0, 0), (0, 0, 32), (0, 0, 64), (0, 0, 96), (0, 1, 0)]


def test_shuffle_stays_within_reach():
    rng = np.random.default_rng(3)
    shuffled = shuffle_within(list(range(2000)), 16, rng)
    assert sorted(shuffled) == list(range(2000))
    assert max(abs(value - place) for place, value in enumerate(shuffled)) < 16
    assert shuffled != list(range(2000))

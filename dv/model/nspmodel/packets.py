"""Input packets"""

import zlib
from dataclasses import dataclass

import numpy as np

from .config import GROUP_CHANNELS

FORMAT_CODE = 0x4E
BEAT_BYTES = 32
BEAT_CHANNELS = 16


@dataclass
class Packet:
    """One packet as a list of 256-bit beats, the last with tlast."""

    beats: list
    beam: int = 0
    first_channel: int = 0
    sequence: int = 0
    samples: int = 0

    def copy(self):
        return Packet(list(self.beats), self.beam, self.first_channel, self.sequence,
                      self.samples)


def beat_bytes(beat):
    """Return the 32 bytes of a beat, byte j holding bits [8j+7:8j]."""
    return int(beat).to_bytes(BEAT_BYTES, "little")


def packet_crc(beats):
    """CRC-32 (IEEE 802.3, as zlib.crc32) over the header and payload beats.

    Follows "Packet format" in the Packet input section of the Novara-SPS
    specification.
    """
    return zlib.crc32(b"".join(beat_bytes(beat) for beat in beats)) & 0xFFFF_FFFF


def header_beat(beam, first_channel, sequence, samples, format_code=FORMAT_CODE):
    """Pack a header beat. Follows "Packet format" in the Packet input section."""
    return ((format_code & 0xFF) | ((samples & 0xFF) << 8) | ((beam & 0xFFFF) << 16)
            | ((first_channel & 0xFFFF) << 32) | ((sequence & 0xFFFF_FFFF) << 48))


def build_packet(beam, first_channel, sequence, power):
    """Build one packet from power [n, 32] of unsigned 16-bit samples.

    Follows "Packet format" in the Packet input section of the Novara-SPS
    specification: two payload beats
    per time sample, channels first + 0..15 then first + 16..31, channel i of
    a beat at bits [16i+15:16i], then a trailer holding the CRC-32.
    """
    power = np.asarray(power, dtype=np.int64)
    samples = power.shape[0]
    beats = [header_beat(beam, first_channel, sequence, samples)]
    for sample in range(samples):
        for half in range(2):
            beat = 0
            for channel in range(BEAT_CHANNELS):
                beat |= (int(power[sample, half * BEAT_CHANNELS + channel]) & 0xFFFF) << (16 * channel)
            beats.append(beat)
    beats.append(packet_crc(beats))
    return Packet(beats, beam, first_channel, sequence, samples)


@dataclass
class Parsed:
    """Fields and checks of one received packet."""

    format_code: int
    samples: int
    beam: int
    first_channel: int
    sequence: int
    crc_ok: bool
    length_ok: bool
    power: np.ndarray


def parse_packet(beats):
    """Decode the header, payload and trailer of a packet as received."""
    header = int(beats[0])
    samples = (header >> 8) & 0xFF
    payload = beats[1:-1]
    crc_ok = len(beats) >= 2 and (int(beats[-1]) & 0xFFFF_FFFF) == packet_crc(beats[:-1])
    length_ok = len(beats) == 2 * samples + 2
    power = np.zeros((samples, GROUP_CHANNELS), dtype=np.int64)
    if length_ok:
        for index, beat in enumerate(payload):
            sample, half = divmod(index, 2)
            for channel in range(BEAT_CHANNELS):
                power[sample, half * BEAT_CHANNELS + channel] = (int(beat) >> (16 * channel)) & 0xFFFF
    return Parsed(header & 0xFF, samples, (header >> 16) & 0xFFFF, (header >> 32) & 0xFFFF,
                  (header >> 48) & 0xFFFF_FFFF, crc_ok, length_ok, power)


def global_index(config, sequence, beam, group):
    """Position of a packet in the global order (sequence, beam, channel group).

    Follows "Packet span and global order" in the Packet input section of
    the Novara-SPS specification.
    """
    return (sequence * config.beams + beam) * config.groups + group


def index_fields(config, index):
    """Inverse of global_index: (sequence, beam, group)."""
    rest, group = divmod(index, config.groups)
    sequence, beam = divmod(rest, config.beams)
    return sequence, beam, group


def packet_stream(config, power, first_sequence=0, samples=None):
    """Cut power [beams, channels, time] into packets in global order.

    samples, when given, maps (sequence, beam, group) to a short sample count.
    """
    beams, channels, length = power.shape
    spans = length // config.span
    packets = []
    for span in range(spans):
        sequence = first_sequence + span
        for beam in range(beams):
            for group in range(channels // GROUP_CHANNELS):
                count = config.span
                if samples is not None:
                    count = samples.get((sequence, beam, group), config.span)
                block = power[beam, group * GROUP_CHANNELS:(group + 1) * GROUP_CHANNELS,
                              span * config.span:span * config.span + count]
                packets.append(build_packet(beam, group * GROUP_CHANNELS, sequence, block.T))
    return packets


def shuffle_within(packets, reach, rng):
    """Reorder packets so none moves more than reach - 1 places from its slot."""
    keys = np.arange(len(packets)) + rng.uniform(0, reach - 1, size=len(packets))
    order = np.argsort(keys, kind="stable")
    return [packets[index] for index in order]

"""Input packet builder"""

import random
import zlib
from dataclasses import dataclass, field

import numpy as np

from .svpackage import nsp_pkg

FORMAT_CODE = 0x4E
BEAT_BYTES = 32
GROUP_CHANNELS = 32
WINDOW_PACKETS = 16


@dataclass
class Packet:
    """One input packet and what was done to it on the way out."""

    beam: int
    first_channel: int
    sequence: int
    span: int
    power: np.ndarray
    format_code: int = FORMAT_CODE
    count: int = None
    faults: list = field(default_factory=list)
    crc_flip: int = 0
    beat_count: int = None
    index: int = 0

    def __post_init__(self):
        if self.count is None:
            self.count = self.power.shape[0]

    def header(self):
        return (self.format_code & 0xFF) | (self.count & 0xFF) << 8 | (self.beam & 0xFFFF) << 16 \
            | (self.first_channel & 0xFFFF) << 32 | (self.sequence & 0xFFFFFFFF) << 48

    def payload(self):
        beats = []
        for sample in self.power:
            for half in range(2):
                word = 0
                for i, value in enumerate(sample[16 * half:16 * half + 16]):
                    word |= int(value) << (16 * i)
                beats.append(word)
        return beats

    def crc(self):
        data = b"".join(beat.to_bytes(BEAT_BYTES, "little") for beat in [self.header()] + self.payload())
        return zlib.crc32(data) ^ self.crc_flip

    def beats(self):
        """Return the beats as (tdata, tlast) pairs, the trailer last."""
        words = [self.header()] + self.payload() + [self.crc()]
        if self.beat_count is not None:
            words = (words[:-1] + [0] * self.beat_count)[:self.beat_count - 1] + [words[-1]] \
                if self.beat_count > 0 else []
        return [(word, index == len(words) - 1) for index, word in enumerate(words)]

    def key(self):
        return (self.sequence, self.beam, self.first_channel // GROUP_CHANNELS)


class PacketStream:
    """Builds the packets of a run in global order (sequence, beam, channel group)
    and applies the requested faults, remembering every packet it produced."""

    def __init__(self, beams, channels, span=8, seed=1, power=None, first_sequence=0,
                 power_sequence=0):
        self.beams = beams
        self.channels = channels
        self.span = span
        self.random = random.Random(seed)
        self.numpy_random = np.random.default_rng(seed)
        self.power = power
        self.power_sequence = power_sequence
        self.next_sequence = first_sequence
        self.sent = []

    @property
    def groups(self):
        return self.channels // GROUP_CHANNELS

    def samples(self, beam, first_channel, sequence):
        """Return span x 32 powers, from the given array, whose first span is that of sequence
        power_sequence, or as noise."""
        if self.power is not None:
            start = (sequence - self.power_sequence) * self.span
            block = self.power[beam, first_channel:first_channel + GROUP_CHANNELS, start:start + self.span]
            return np.ascontiguousarray(block.T).astype(np.uint16)
        return self.numpy_random.integers(900, 1100, size=(self.span, GROUP_CHANNELS), dtype=np.uint16)

    # Build packets in global order
    def ordered(self, sequences):
        packets = []
        for sequence in range(self.next_sequence, self.next_sequence + sequences):
            for beam in range(self.beams):
                for group in range(self.groups):
                    first = group * GROUP_CHANNELS
                    packets.append(Packet(beam, first, sequence, self.span,
                                          self.samples(beam, first, sequence)))
        self.next_sequence += sequences
        for index, packet in enumerate(packets):
            packet.index = index
        return packets

    # Reorder within the window
    def reorder(self, packets, reach=WINDOW_PACKETS - 1):
        keyed = sorted(enumerate(packets), key=lambda item: item[0] + self.random.uniform(0, reach))
        result = [packet for _, packet in keyed]
        for position, packet in enumerate(result):
            displacement = abs(position - packets.index(packet))
            assert displacement <= reach, f"packet moved {displacement} places"
            if displacement:
                packet.faults.append("reordered")
        return result

    def lose(self, packets, probability=0.0, indices=()):
        kept = []
        for position, packet in enumerate(packets):
            if position in indices or self.random.random() < probability:
                packet.faults.append("lost")
                self.sent.append(packet)
                continue
            kept.append(packet)
        return kept

    def duplicate(self, packets, probability=0.0, indices=(), distance=3):
        result = list(packets)
        for position in sorted(range(len(packets)), reverse=True):
            if position in indices or self.random.random() < probability:
                copy = self._copy(packets[position], "duplicate")
                result.insert(min(len(result), result.index(packets[position]) + 1 + distance), copy)
        return result

    def delay(self, packets, indices, distance=WINDOW_PACKETS + 4):
        """Move packets later than the window allows."""
        result = list(packets)
        for position in indices:
            packet = packets[position]
            packet.faults.append("late")
            where = result.index(packet)
            result.pop(where)
            result.insert(min(len(result), where + distance), packet)
        return result

    def corrupt_crc(self, packet, bit=None):
        packet.crc_flip = 1 << (self.random.randrange(32) if bit is None else bit)
        packet.faults.append("crc")
        return packet

    def bad_header(self, packet, kind="format"):
        if kind == "format":
            packet.format_code = FORMAT_CODE ^ 0x01
        elif kind == "beam":
            packet.beam = self.beams
        elif kind == "channel":
            packet.first_channel = self.channels
        elif kind == "misaligned":
            packet.first_channel += 1
        elif kind == "count_zero":
            packet.count = 0
            packet.power = packet.power[:0]
        elif kind == "count_large":
            packet.count = self.span + 1
            extra = np.zeros((1, GROUP_CHANNELS), dtype=np.uint16)
            packet.power = np.concatenate([packet.power, extra])
        else:
            raise ValueError(kind)
        packet.faults.append(f"header_{kind}")
        return packet

    def shorten(self, packet, count):
        """Send only the first `count` samples, a legal short packet."""
        packet.power = packet.power[:count]
        packet.count = count
        packet.faults.append("short")
        return packet

    def truncate(self, packet, beats):
        """Send a beat count that disagrees with the header."""
        packet.beat_count = beats
        packet.faults.append("length")
        return packet

    def _copy(self, packet, fault):
        copy = Packet(packet.beam, packet.first_channel, packet.sequence, packet.span,
                      packet.power.copy(), packet.format_code, packet.count, [fault],
                      packet.crc_flip, packet.beat_count, packet.index)
        return copy

    # Account for every sample a valid packet carries
    def delivered(self, packets=None):
        """Return {(beam, channel, input sample): power} over packets sent without a fault
        that makes them invalid."""
        invalid = {"lost", "crc", "length", "late", "duplicate"}
        result = {}
        for packet in packets if packets is not None else self.sent:
            if invalid.intersection(packet.faults) or any(f.startswith("header") for f in packet.faults):
                continue
            for k in range(packet.count):
                for c in range(GROUP_CHANNELS):
                    result[(packet.beam, packet.first_channel + c, packet.sequence * packet.span + k)] = \
                        int(packet.power[k, c])
        return result


def check_package_agrees():
    """Compare the fixed packet constants here with nsp_pkg."""
    package = nsp_pkg()
    assert package.constants["PacketFormat"] == FORMAT_CODE
    assert package.constants["AxisDataW"] == 8 * BEAT_BYTES
    assert package.constants["GroupChannels"] == GROUP_CHANNELS
    assert package.constants["WindowSlots"] == WINDOW_PACKETS

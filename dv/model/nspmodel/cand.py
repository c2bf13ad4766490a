"""Candidate descriptors and triggers"""

import struct
from collections import Counter
from dataclasses import dataclass, field

from .cluster import time_difference

DESCRIPTOR_BYTES = 64
SAMPLE_TIME_BITS = 35
HOLD_WINDOW = 1 << 17
DROP_BEHIND = 1 << 16
DROP_AHEAD = 1 << 18


class Descriptor(bytes):
    """A packed descriptor that keeps the floating-point S/N of its peak as snr_value, so a
    test can hold the S/N field to the contract of *Search* and every other byte exactly."""

    def __new__(cls, data, snr_value=None):
        packed = super().__new__(cls, data)
        packed.snr_value = snr_value
        return packed


def descriptor(candidate, sequence):
    """Pack a normal descriptor. Follows "Candidate descriptors" in the Search section."""
    flags = int(candidate.forced) | (int(candidate.flushed) << 1) | ((candidate.epoch & 3) << 4)
    packed = struct.pack("<IBBHHBBIQIIQQII8x", sequence & 0xFFFF_FFFF, 0, candidate.level,
                         candidate.beam, candidate.snr, candidate.width, flags, candidate.sweep,
                         candidate.sample_time, candidate.sweep_low, candidate.sweep_high,
                         candidate.time_low, candidate.time_high, candidate.hits, 0)
    return Descriptor(packed, candidate.value)


def overflow_descriptor(lost, sequence):
    """Pack an overflow descriptor: sequence, type 1 and the lost count only."""
    data = bytearray(DESCRIPTOR_BYTES)
    struct.pack_into("<IB", data, 0, sequence & 0xFFFF_FFFF, 1)
    struct.pack_into("<I", data, 52, lost & 0xFFFF_FFFF)
    return bytes(data)


@dataclass
class TriggerRecord:
    """trigger_t. Follows "Trigger records" in the Search section."""

    beam: int
    level: int
    sweep: int
    sample_time: int
    width: int
    snr: int
    dump_start: int
    dump_length: int
    value: float = field(default=None, compare=False)


class CandidateWriter:
    """nsp_cand: descriptors in order, trigger records after the hold-off.

    Follows "Candidate descriptors", "Overflow accounting" and "Trigger
    records" in the Search section of the Novara-SPS specification. The ring
    and both queues are taken as never full unless drop() is called, because
    their fill depends on host and port timing that a transaction model
    does not have.
    """

    def __init__(self, config, dump_length_bits=16):
        self.config = config
        self.dump_length_max = (1 << dump_length_bits) - 1
        self.sequence = 0
        self.lost = 0
        self.descriptors = []
        self.triggers = []
        self.holdoff_end = {}
        self.counters = Counter()
        self.beam_counters = {}

    def _count(self, beam, name):
        self.beam_counters.setdefault(beam, Counter())[name] += 1

    def candidate(self, candidate):
        """Write one candidate, after an overflow descriptor if some were lost."""
        if self.lost:
            self.descriptors.append(overflow_descriptor(self.lost, self.sequence))
            self.sequence += 1
            self.lost = 0
        self.descriptors.append(descriptor(candidate, self.sequence))
        self.sequence += 1
        self._count(candidate.beam, "CountCandidates")

    def drop(self, candidate):
        """Count a candidate that found the queue full or the ring faulted."""
        self.lost += 1
        self._count(candidate.beam, "CountCandOverflow")

    def progress(self, sample_time):
        """Take the search's progress, the first sample time of an item of any beam, and drop
        every hold-off end that lies DROP_BEHIND samples or more before it or more than
        DROP_AHEAD samples after it, modulo 2^35.

        The block's walk checks each end at some later cycle, while the model checks every end
        at every item. *Search* states that the moment of the drop never changes an outcome."""
        for beam, end in list(self.holdoff_end.items()):
            lead = time_difference(end, sample_time)
            if lead <= -DROP_BEHIND or lead > DROP_AHEAD:
                del self.holdoff_end[beam]

    def trigger(self, event):
        """Send a trigger record for a cluster's trigger event unless the beam's hold-off
        blocks it. The hold-off ends at the last queued trigger's time plus the hold-off, and it
        holds a trigger off when that end lies 1 to HOLD_WINDOW samples after the trigger's time,
        modulo 2^35, and progress() has not dropped it."""
        config = self.config
        end = self.holdoff_end.get(event.beam)
        if end is not None and 1 <= time_difference(end, event.sample_time) <= HOLD_WINDOW:
            self._count(event.beam, "CountTriggerHoldoff")
            return None
        record = TriggerRecord(
            event.beam, event.level, event.sweep, event.sample_time, event.width, event.snr,
            (event.sample_time - event.sweep - config.dump_pre) % (1 << SAMPLE_TIME_BITS),
            min(event.sweep + config.dump_pre + config.dump_post + 1, self.dump_length_max),
            event.value)
        self.holdoff_end[event.beam] = \
            (event.sample_time + config.trigger_holdoff) % (1 << SAMPLE_TIME_BITS)
        self.triggers.append(record)
        self._count(event.beam, "CountTriggers")
        return record

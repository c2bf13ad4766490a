"""Packet ingest"""

import zlib
from collections import Counter
from dataclasses import dataclass

import numpy as np

from .config import GRAIN_SAMPLES, GROUP_CHANNELS, WINDOW_SLOTS
from .packets import FORMAT_CODE, global_index, index_fields

MAX_BEATS = 66
MIN_JUMP = 32
SEQUENCE_SPACE = 1 << 32
SEARCHING = ("prime", "run", "rejoin")
SLOT_COUNTERS = ("CountFlaggedGap", "CountFlaggedReject")
PACKET_COUNTERS = ("CountFlaggedShort", "CountFlaggedOff", "CountFlaggedQuar")


@dataclass
class Tile:
    """One released tile of 32 channels by P samples, in global order.

    power is [P, 32]. present is [P], true where a sample is passed on.
    """

    index: int
    sequence: int
    beam: int
    group: int
    power: np.ndarray
    present: np.ndarray


@dataclass
class Event:
    """One error event as ingest reports it."""

    kind: str
    beam: int
    grain: int
    detail: int


@dataclass
class Checked:
    """Header fields and check outcome of one packet."""

    kind: object
    detail: int
    beam: int
    first_channel: int
    sequence: int
    samples: int
    in_range: bool
    power: object


def check_packet(beats, config):
    """Run the packet checks in order and return the first failure, if any.

    Follows "Checks" in the Packet input section of the Novara-SPS
    specification: CRC, then header fields, then length.
    """
    beats = [int(beat) for beat in beats]
    received = len(beats)
    kept = beats[:MAX_BEATS]
    header = kept[0]
    format_code = header & 0xFF
    samples = (header >> 8) & 0xFF
    beam = (header >> 16) & 0xFFFF
    first_channel = (header >> 32) & 0xFFFF
    sequence = (header >> 48) & 0xFFFF_FFFF
    header_bits = ((format_code != FORMAT_CODE)
                   | (int(not 1 <= samples <= config.span) << 1)
                   | (int(beam >= config.beams) << 2)
                   | (int(first_channel % GROUP_CHANNELS != 0
                          or first_channel >= config.channels) << 3))

    # Place the packet by beam, channel and sequence alone, as Checks says
    in_range = (header_bits >> 2) == 0

    # Take the last beat as the trailer, even past the discard point
    body = b"".join(beat.to_bytes(32, "little") for beat in beats[:-1])
    crc_ok = received >= 2 and zlib.crc32(body) & 0xFFFF_FFFF == beats[-1] & 0xFFFF_FFFF

    kind, detail = None, 0
    if not crc_ok:
        kind = "ErrCrc"
    elif header_bits:
        kind, detail = "ErrHeader", header_bits
    elif received != 2 * samples + 2:
        kind, detail = "ErrLength", min(received, 0xFFFF)
    power = None
    if kind is None:
        payload = np.array([[(beat >> (16 * channel)) & 0xFFFF for channel in range(16)]
                            for beat in beats[1:-1]], dtype=np.int64)
        power = payload.reshape(samples, GROUP_CHANNELS)
    return Checked(kind, detail, beam, first_channel, sequence, samples, in_range, power)


class Ingest:
    """Ingest with its 16-slot reorder window, for one configuration.

    Follows the Packet input section of the Novara-SPS specification.
    Packets are taken whole in arrival order. Sequence numbers wrap at 2^32
    and the global order wraps with them, so the model places each packet at
    the sequence nearest the head's and counts on past 2^32, which gives
    tiles, grains and events unwrapped values. beam_state maps a beam to
    "off", "prime", "run", "quarantine" or "rejoin" and defaults to "run",
    or is a function of (beam, grain) that returns the state.
    input_stopped stands for FLUSH_TIMEOUT cycles without a stored packet.
    poisoned holds (sequence, beam, group, sample) of stored samples whose payload word reads
    back uncorrectable.
    """

    def __init__(self, config, beam_state=None, poisoned=()):
        self.config = config
        self.beam_state = beam_state if beam_state is not None else {}
        self.poisoned = set(poisoned)
        self.jump_distance = max(config.beams * config.groups, MIN_JUMP)
        self.passed = Counter()
        self.head = 0
        self.slots = {}
        self.rejected = set()
        self.filled_below = {}
        self.jump = None
        self.jump_head = 0
        self.released = []
        self.events = []
        self.resyncs = []
        self.stored = 0
        self.counters = {beam: Counter() for beam in range(config.beams)}

    def state(self, beam, grain):
        if callable(self.beam_state):
            return self.beam_state(beam, grain)
        return self.beam_state.get(beam, "run")

    def first_grain(self, sequence):
        return sequence * self.config.span // GRAIN_SAMPLES

    def accept(self, packet):
        """Handle one packet as it completes, returning True if it was stored."""
        beats = packet.beats if hasattr(packet, "beats") else packet
        config = self.config
        checked = check_packet(beats, config)
        in_range = checked.in_range
        sequence = self._unwrap(checked.sequence)
        index = None
        if in_range:
            index = global_index(config, sequence, checked.beam,
                                 checked.first_channel // GROUP_CHANNELS)
        log_beam = checked.beam if checked.beam < config.beams else 0
        grain = self.first_grain(sequence) if in_range else self._head_grain()

        # Reject on the first failed check
        if checked.kind is not None:
            detail = checked.detail
            if checked.kind in ("ErrCrc", "ErrHeader") and checked.beam >= config.beams:
                detail |= 0x8000
            counter = "CountCrcFail" if checked.kind == "ErrCrc" else "CountHeaderFail"
            self.counters[log_beam][counter] += 1
            self.events.append(Event(checked.kind, log_beam, grain, detail))
            if index is not None and 0 <= self._distance(index) < WINDOW_SLOTS:
                self.rejected.add(index)
            return False

        # Handle sequence jumps
        self._expire_jump()
        if self._is_jump(index):
            confirmed = config.beams == 1 or (self.jump is not None
                                              and self.jump[0] != checked.beam)
            if not confirmed:
                self.jump = (checked.beam, index)
                self.jump_head = self.head
                self.counters[checked.beam]["CountHeaderFail"] += 1
                self.events.append(Event("ErrSeqJump", checked.beam, grain, 0))
                return False
            lowest = index
            if self.jump is not None and self._distance(self.jump[1]) < self._distance(index):
                lowest = self.jump[1]
            self._resynchronize(lowest)
            self.events.append(Event("ErrSeqJump", checked.beam, self.resyncs[-1], 1))

        # Drop duplicates and late packets
        distance = self._distance(index)
        if distance < 0:
            if distance >= -WINDOW_SLOTS and self.filled_below.get(index, False):
                kind, counter = "ErrDuplicate", "CountDuplicate"
            else:
                kind, counter = "ErrLate", "CountLate"
            self.counters[checked.beam][counter] += 1
            self.events.append(Event(kind, checked.beam, grain, checked.first_channel // 32))
            return False
        if index in self.slots:
            self.counters[checked.beam]["CountDuplicate"] += 1
            self.events.append(Event("ErrDuplicate", checked.beam, grain,
                                     checked.first_channel // 32))
            return False

        # Advance past the window if needed, then store
        while self._distance(index) >= WINDOW_SLOTS:
            self._release_head()
        self.slots[index] = (checked.power, checked.samples)
        self.stored += 1
        while self.head in self.slots:
            self._release_head()
        return True

    def input_stopped(self):
        """Expire the flush timer: release up to the newest full slot."""
        if self.slots:
            newest = max(self.slots, key=self._distance)
            while self._distance(newest) >= 0:
                self._release_head()

    def _distance(self, index):
        """Signed distance of index from the head, in the unwrapped order."""
        return index - self.head

    def _unwrap(self, sequence):
        """The sequence number nearest the head's that equals sequence modulo 2^32, never
        below 0."""
        head, _, _ = index_fields(self.config, self.head)
        half = SEQUENCE_SPACE // 2
        unwrapped = head + (sequence - head + half) % SEQUENCE_SPACE - half
        return unwrapped if unwrapped >= 0 else unwrapped + SEQUENCE_SPACE

    def _is_jump(self, index):
        distance = self._distance(index)
        return distance >= self.jump_distance or distance < -self.jump_distance

    def _expire_jump(self):
        """Clear a jump record whose index has come within J of the head, or once the head has
        moved 2J places since the record was made."""
        if self.jump is None:
            return
        aged = self.head - self.jump_head >= 2 * self.jump_distance
        if aged or not self._is_jump(self.jump[1]):
            self.jump = None

    def _head_grain(self):
        sequence, _, _ = index_fields(self.config, self.head)
        return self.first_grain(sequence)

    def _resynchronize(self, lowest):
        """Release every slot and move the head to the round that holds lowest."""
        for _ in range(WINDOW_SLOTS):
            self._release_head()
        sequence, _, _ = index_fields(self.config, lowest)
        self.head = global_index(self.config, sequence, 0, 0)
        self.slots = {}
        self.rejected = set()
        self.filled_below = {}
        self.jump = None
        self.resyncs.append(self.first_grain(sequence))

    def _flag_poisoned(self, sequence, beam, group, samples, power, present):
        """Flag the stored samples of a tile whose payload word is uncorrectable.

        Follows "Flagged samples and accounting" in the Packet input section: each such
        sample flags its 32 channels as rejected and is reported once as ErrUncorrectable.
        """
        for sample in range(samples):
            if (sequence, beam, group, sample) not in self.poisoned:
                continue
            power[sample] = 0
            present[sample] = False
            self.counters[beam]["CountFlaggedReject"] += GROUP_CHANNELS
            self.events.append(Event("ErrUncorrectable", beam,
                                     self.first_grain(sequence) + sample // GRAIN_SAMPLES,
                                     group << 5 | sample))

    def _release_head(self):
        """Release the head slot as a tile and count its samples.

        Follows "Flagged samples and accounting" in the Packet input section.
        """
        config = self.config
        index = self.head
        sequence, beam, group = index_fields(config, index)
        state = self.state(beam, self.first_grain(sequence))
        searching = state in SEARCHING
        counters = self.counters[beam]
        span = config.span
        power = np.zeros((span, GROUP_CHANNELS), dtype=np.int64)
        present = np.zeros(span, dtype=bool)
        slot = self.slots.pop(index, None)
        if slot is not None:
            packet_power, samples = slot
            counters["CountReceived"] += 1
            counters["CountFlaggedShort"] += (span - samples) * GROUP_CHANNELS
            if searching:
                power[:samples] = packet_power
                present[:samples] = True
                self._flag_poisoned(sequence, beam, group, samples, power, present)
                self.passed[beam] += int(present.sum()) * GROUP_CHANNELS
            elif state == "off":
                counters["CountFlaggedOff"] += samples * GROUP_CHANNELS
                counters["CountDroppedOff"] += 1
            else:
                counters["CountFlaggedQuar"] += samples * GROUP_CHANNELS
        elif index in self.rejected:
            counters["CountFlaggedReject"] += span * GROUP_CHANNELS
        else:
            counters["CountFlaggedGap"] += span * GROUP_CHANNELS
            if searching:
                self.events.append(Event("ErrGap", beam, self.first_grain(sequence), group))
        self.rejected.discard(index)
        self.filled_below[index] = slot is not None
        self.filled_below.pop(index - WINDOW_SLOTS, None)
        self.released.append(Tile(index, sequence, beam, group, power, present))
        self.head += 1
        self._expire_jump()

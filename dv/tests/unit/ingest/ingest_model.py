"""Packet builder and transaction model of nsp_ingest, written from the packet input chapter."""

import zlib

FORMAT = 0x4E
WINDOW = 16
GROUP_CHANNELS = 32
SEQUENCES = 1 << 32

# Beam states
OFF, PRIME, RUN, QUARANTINE, REJOIN = range(5)
SEARCHING = (PRIME, RUN, REJOIN)

# Error kinds and the ingest unit code
ERR_CRC, ERR_HEADER, ERR_LENGTH, ERR_SEQ_JUMP, ERR_DUPLICATE, ERR_LATE, ERR_GAP = range(7)
ERR_CORRECTABLE, ERR_UNCORRECTABLE = 8, 9
UNIT_INGEST = 0

# Counter indices
(RECEIVED, FLAGGED_GAP, FLAGGED_REJECT, FLAGGED_SHORT, FLAGGED_OFF, FLAGGED_QUAR, DUPLICATE,
 LATE, CRC_FAIL, HEADER_FAIL, DROPPED_OFF) = range(11)
COUNTER_NAMES = ["received", "flagged_gap", "flagged_reject", "flagged_short", "flagged_off",
                 "flagged_quar", "duplicate", "late", "crc_fail", "header_fail", "dropped_off"]


def beat_bytes(beat):
    return beat.to_bytes(32, "little")


class Packet:
    """One packet as sent, with every field that the checks look at."""

    def __init__(self, beam, channel, seq, samples, fmt=FORMAT, count=None, bad_crc=False,
                 beat_delta=0):
        self.beam = beam
        self.channel = channel
        self.seq = seq
        self.samples = samples
        self.fmt = fmt
        self.count = len(samples) if count is None else count
        self.bad_crc = bad_crc
        self.beat_delta = beat_delta

    def beats(self):
        """Return the beats of the packet, the last one carrying tlast."""
        header = (self.fmt | (self.count << 8) | (self.beam << 16) | (self.channel << 32)
                  | (self.seq << 48))
        body = [header]
        for sample in self.samples:
            for half in range(2):
                word = 0
                for channel in range(16):
                    word |= sample[16 * half + channel] << (16 * channel)
                body.append(word)
        if self.beat_delta < 0:
            body = body[:len(body) + self.beat_delta]
        for extra in range(self.beat_delta):
            body.append(0x1234 + extra)
        crc = zlib.crc32(b"".join(beat_bytes(beat) for beat in body))
        if self.bad_crc:
            crc ^= 1
        return body + [crc]


class IngestModel:
    """Window, release and accounting of nsp_ingest as the specification states them."""

    def __init__(self, beams, channels, span, prime_start, epoch, frame_grains=0):
        self.beams = beams
        self.channels = channels
        self.groups = channels // GROUP_CHANNELS
        self.round = beams * self.groups
        self.order = SEQUENCES * self.round
        self.jump_distance = max(self.round, 2 * WINDOW)
        self.span = span
        self.prime_start = list(prime_start)
        self.epoch = epoch
        self.state = [RUN] * beams
        self.searching = [False] * beams
        self.span_state = [RUN] * beams
        self.head = None
        self.slots = {}
        self.rejected = set()
        self.full_behind = set()
        self.jump = None
        self.jump_age = 0
        self.beats = []
        self.events = []
        self.counters = [[0] * len(COUNTER_NAMES) for _ in range(beams)]
        self.tiles = [0] * beams
        self.tile_samples = [0] * beams
        self.released_stored = [0] * beams
        self.passed = [0] * beams
        self.poisoned_samples = [0] * beams
        self.poisoned = set()
        self.spans = []
        self.span_filled = [[] for _ in range(beams)]
        self.frame_grains = frame_grains
        self.ticks = []

    # Global order, which wraps with the sequence number
    def index(self, seq, beam, channel):
        return (seq * self.beams + beam) * self.groups + channel // GROUP_CHANNELS

    def distance(self, index, base):
        """Signed distance from base to index, modulo the order."""
        step = (index - base) % self.order
        return step - self.order if step >= self.order // 2 else step

    def after(self, index, steps):
        return (index + steps) % self.order

    def decode(self, index):
        group = index % self.groups
        beam = (index // self.groups) % self.beams
        return index // self.round, beam, group

    def grain(self, seq):
        return (seq * self.span // 8) & 0xFFFFFFFF

    def log(self, kind, beam, grain, detail, span=None):
        """Log one event. A packet or tile event covers every grain of its packet span."""
        if span is None:
            span = self.span // 8 - 1
        self.events.append((kind, UNIT_INGEST, beam, grain, detail, span))

    def count(self, beam, counter, amount=1):
        self.counters[beam][counter] += amount

    # Release in global order
    def release_one(self):
        index = self.head
        seq, beam, group = self.decode(index)
        packet = self.slots.pop(index, None)
        rejected = index in self.rejected
        self.rejected.discard(index)
        if packet is not None:
            self.full_behind.add(index)
            self.released_stored[beam] += self.span
        self.head = self.after(self.head, 1)
        self.jump_age += 1
        self.full_behind = {i for i in self.full_behind if self.distance(i, self.head) >= -WINDOW}
        self.check_record()
        self.emit_tile(index, seq, beam, group, packet, rejected)

    def is_jump(self, index):
        distance = self.distance(index, self.head)
        return distance >= self.jump_distance or distance < -self.jump_distance

    def check_record(self):
        """Clear a jump record that no longer meets the jump rule for the head, or once the head
        has moved 2J places since the record was made."""
        if self.jump is None:
            return
        if not self.is_jump(self.jump[1]) or self.jump_age >= 2 * self.jump_distance:
            self.jump = None

    def release_to(self, new_head):
        while self.distance(new_head, self.head) > 0:
            self.release_one()

    def chase(self):
        while self.head in self.slots:
            self.release_one()

    def header(self, seq, beam, state, flush):
        return {"is_header": 1, "beam": beam, "grain": self.grain(seq), "level": 0,
                "epoch": self.epoch, "state": state, "prime_start": self.prime_start[beam],
                "flush": flush}

    def emit_tile(self, index, seq, beam, group, packet, rejected):
        span = self.span
        if group == 0:
            self.span_state[beam] = self.state[beam]
        state = self.span_state[beam]
        searching = state in SEARCHING
        grain = self.grain(seq)
        last_group = int(group == self.groups - 1)
        if beam == 0 and group == 0 and self.frame_grains:
            # A frame starts in this span when a multiple of FRAME_GRAINS lies in its grains
            if any((grain + k) % self.frame_grains == 0 for k in range(span // 8)):
                self.ticks.append(grain)
        if group == 0:
            if searching:
                flush = int(grain == self.prime_start[beam])
                self.beats.append(dict(self.header(seq, beam, state, flush), group=0, sample=0,
                                       present=0, power=0, last_group=0, last=0))
            elif self.searching[beam]:
                self.beats.append(dict(self.header(seq, beam, state, 1), group=0, sample=0,
                                       present=0, power=0, last_group=1, last=1))
            self.searching[beam] = searching
        self.tiles[beam] += 1
        self.tile_samples[beam] += span
        if group == 0:
            self.span_filled[beam] = []
        self.span_filled[beam].append(packet is not None)
        if last_group:
            filled = self.span_filled[beam]
            self.spans.append((beam, grain, int(not any(filled)), int(all(filled))))
        if packet is None:
            self.count(beam, FLAGGED_REJECT if rejected else FLAGGED_GAP, 32 * span)
            if searching and not rejected:
                self.log(ERR_GAP, beam, grain, group)
        elif state == OFF:
            self.count(beam, FLAGGED_OFF, 32 * span)
            self.count(beam, DROPPED_OFF)
        elif state == QUARANTINE:
            self.count(beam, FLAGGED_QUAR, 32 * span)
        else:
            n = len(packet.samples)
            lost = [k for k in range(n) if (index, k) in self.poisoned]
            for sample in lost:
                self.log(ERR_UNCORRECTABLE, beam, grain + sample // 8, (group << 5) | sample, 0)
            self.passed[beam] += 32 * (n - len(lost))
            self.poisoned_samples[beam] += 32 * len(lost)
            self.count(beam, FLAGGED_REJECT, 32 * len(lost))
            if n < span:
                self.count(beam, FLAGGED_SHORT, 32 * (span - n))
        if searching:
            header = self.header(seq, beam, state, 0)
            header["flush"] = int(grain == self.prime_start[beam])
            for sample in range(span):
                present = (packet is not None and sample < len(packet.samples)
                           and (index, sample) not in self.poisoned)
                power = 0
                if present:
                    for channel, value in enumerate(packet.samples[sample]):
                        power |= value << (16 * channel)
                self.beats.append(dict(header, is_header=0, group=group, sample=sample,
                                       present=int(present), power=power, last_group=last_group,
                                       last=int(last_group and sample == span - 1)))

    # Packet handling
    def packet(self, packet):
        beats = len(packet.beats())
        beam_ok = packet.beam < self.beams
        channel_ok = packet.channel < self.channels and packet.channel % GROUP_CHANNELS == 0
        count_ok = 1 <= packet.count <= self.span
        fields_ok = beam_ok and channel_ok
        cause = None
        detail = 0
        if packet.bad_crc:
            cause = ERR_CRC
        elif packet.fmt != FORMAT or not count_ok or not beam_ok or not channel_ok:
            cause = ERR_HEADER
            detail = ((packet.fmt != FORMAT) | (not count_ok) << 1 | (not beam_ok) << 2
                      | (not channel_ok) << 3)
        elif beats != 2 * packet.count + 2:
            cause = ERR_LENGTH
            detail = beats
        if cause is not None:
            beam = packet.beam if beam_ok else 0
            if not beam_ok:
                detail |= 1 << 15
            if fields_ok:
                grain = self.grain(packet.seq)
            else:
                grain = self.grain(self.head // self.round) if self.head is not None else 0
            self.log(cause, beam, grain, detail)
            self.count(beam, CRC_FAIL if cause == ERR_CRC else HEADER_FAIL)
            if fields_ok and self.head is not None:
                index = self.index(packet.seq, packet.beam, packet.channel)
                if 0 <= self.distance(index, self.head) < WINDOW and index not in self.slots:
                    self.rejected.add(index)
            return
        index = self.index(packet.seq, packet.beam, packet.channel)
        if self.head is None:
            self.head = index - index % self.round
        self.place(packet, index)

    def place(self, packet, index):
        beam = packet.beam
        grain = self.grain(packet.seq)
        group = packet.channel // GROUP_CHANNELS
        distance = self.distance(index, self.head)
        if 0 <= distance < WINDOW:
            if index in self.slots:
                self.count(beam, DUPLICATE)
                self.log(ERR_DUPLICATE, beam, grain, group)
            else:
                self.store(packet, index)
        elif -WINDOW <= distance < 0:
            if index in self.full_behind:
                self.count(beam, DUPLICATE)
                self.log(ERR_DUPLICATE, beam, grain, group)
            else:
                self.count(beam, LATE)
                self.log(ERR_LATE, beam, grain, group)
        elif -self.jump_distance <= distance < 0:
            self.count(beam, LATE)
            self.log(ERR_LATE, beam, grain, group)
        elif WINDOW <= distance < self.jump_distance:
            self.release_to(self.after(index, 1 - WINDOW))
            self.store(packet, index)
        elif self.beams == 1 or (self.jump is not None and self.jump[0] != beam):
            lower = index
            if self.jump is not None and self.distance(self.jump[1], index) < 0:
                lower = self.jump[1]
            self.jump = None
            self.release_to(self.after(self.head, WINDOW))
            self.jump = None
            self.head = lower - lower % self.round
            # Log the jump after the released slots and prime the searching beams at the new head
            new_grain = self.grain(self.head // self.round)
            self.log(ERR_SEQ_JUMP, beam, new_grain, 1)
            for other in range(self.beams):
                if self.state[other] in SEARCHING:
                    self.state[other] = PRIME
                    self.prime_start[other] = new_grain
            self.slots.clear()
            self.rejected.clear()
            self.full_behind.clear()
            self.place(packet, index)
        else:
            self.count(beam, HEADER_FAIL)
            self.log(ERR_SEQ_JUMP, beam, grain, 0)
            self.jump = (beam, index)
            self.jump_age = 0

    def store(self, packet, index):
        self.count(packet.beam, RECEIVED)
        self.slots[index] = packet
        self.rejected.discard(index)
        self.chase()

    def flush(self):
        """Apply the flush timer: release through the newest full slot."""
        if self.slots:
            newest = max(self.slots, key=lambda index: self.distance(index, self.head))
            self.release_to(self.after(newest, 1))

    def reconfigure(self, beams, channels, span):
        """Apply a new mode: release through the newest full slot and start the window afresh."""
        self.flush()
        self.beams = beams
        self.channels = channels
        self.groups = channels // GROUP_CHANNELS
        self.round = beams * self.groups
        self.order = SEQUENCES * self.round
        self.jump_distance = max(self.round, 2 * WINDOW)
        self.span = span
        self.head = None
        self.slots.clear()
        self.rejected.clear()
        self.full_behind.clear()
        self.jump = None

    def check_accounting(self):
        """Every released channel-sample is passed on or counted under exactly one cause."""
        for beam in range(len(self.counters)):
            counters = self.counters[beam]
            stored = 32 * self.released_stored[beam]
            empty = counters[FLAGGED_GAP] + counters[FLAGGED_REJECT] - self.poisoned_samples[beam]
            assert 32 * self.tile_samples[beam] == stored + empty, beam
            flagged = (counters[FLAGGED_SHORT] + counters[FLAGGED_OFF] + counters[FLAGGED_QUAR]
                       + self.poisoned_samples[beam])
            assert stored == self.passed[beam] + flagged, beam

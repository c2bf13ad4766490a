"""Reference model of the host ring, descriptors and trigger records"""

from nsptb.svpackage import nsp_pkg

PKG = nsp_pkg()
SWEEP_W = PKG.constants["SweepW"]
TIME_W = PKG.constants["SampleTimeW"]
TIME_MODULUS = 1 << TIME_W
GRAIN_SAMPLES = PKG.constants["GrainSamples"]
HOLD_WINDOW = 1 << 17
DROP_BEHIND = 1 << 16
DROP_AHEAD = 1 << 18
DESCRIPTOR_BYTES = 64
TYPE_NORMAL = 0
TYPE_OVERFLOW = 1


def put(buffer, offset, size, value):
    buffer[offset:offset + size] = value.to_bytes(size, "little")


def descriptor(seq, candidate=None, lost=0):
    """Return the 64 descriptor bytes of a candidate, or of an overflow record."""
    data = bytearray(DESCRIPTOR_BYTES)
    put(data, 0, 4, seq)
    if candidate is None:
        put(data, 4, 1, TYPE_OVERFLOW)
        put(data, 52, 4, lost)
        return bytes(data)
    c = candidate
    put(data, 4, 1, TYPE_NORMAL)
    put(data, 5, 1, c["level"])
    put(data, 6, 2, c["beam"])
    put(data, 8, 2, c["snr"])
    put(data, 10, 1, c["width"])
    put(data, 11, 1, c["forced"] | (c["flushed"] << 1) | (c["epoch"] << 4))
    put(data, 12, 4, c["sweep"])
    put(data, 16, 8, c["sample_time"])
    put(data, 24, 4, c["sweep_low"])
    put(data, 28, 4, c["sweep_high"])
    put(data, 32, 8, c["time_low"])
    put(data, 40, 8, c["time_high"])
    put(data, 48, 4, c["hits"])
    return bytes(data)


def parse(data):
    """Split descriptor bytes into sequence number, type and lost count."""
    return (int.from_bytes(data[0:4], "little"), data[4], int.from_bytes(data[52:56], "little"))


def time_difference(first, second):
    """first - second modulo 2^35, read as a signed number."""
    half = TIME_MODULUS >> 1
    return (first - second + half) % TIME_MODULUS - half


def holds(end, time):
    """Tell whether a hold-off end holds off a trigger at `time`."""
    return 1 <= (end - time) % TIME_MODULUS <= HOLD_WINDOW


def grain_of(candidate):
    return candidate["sample_time"] // GRAIN_SAMPLES


class RingChecker:
    """Checks what the host sees against the candidates offered to the block.

    Every normal descriptor must be the next offered candidate that the ring has not yet
    accounted for, byte for byte, and every candidate skipped over must be paid for by the lost
    count of an overflow descriptor. Sequence numbers restart at 0 whenever the ring is set up.
    """

    def __init__(self):
        self.offered = []
        self.seen = []
        self.next_seq = 0
        self.next_candidate = 0
        self.lost_paid = 0
        self.skipped = []
        self.normals_per_beam = {}

    def offer(self, candidate):
        self.offered.append(candidate)

    def restart(self):
        self.next_seq = 0

    def host_reads(self, data):
        seq, kind, lost = parse(data)
        assert seq == self.next_seq, f"sequence {seq}, expected {self.next_seq}"
        self.next_seq = (self.next_seq + 1) & 0xFFFFFFFF
        self.seen.append((kind, lost))
        if kind == TYPE_OVERFLOW:
            assert lost > 0, "overflow descriptor with a zero count"
            assert data == descriptor(seq, lost=lost), "overflow descriptor has stray fields"
            self.lost_paid += lost
            return
        assert kind == TYPE_NORMAL, f"descriptor type {kind}"
        for index in range(self.next_candidate, len(self.offered)):
            if data == descriptor(seq, self.offered[index]):
                self.skipped.extend(range(self.next_candidate, index))
                self.next_candidate = index + 1
                beam = self.offered[index]["beam"]
                self.normals_per_beam[beam] = self.normals_per_beam.get(beam, 0) + 1
                return
        raise AssertionError(f"descriptor {seq} matches no candidate still owed: {data.hex()}")

    def normals(self):
        return sum(self.normals_per_beam.values())

    def settle(self):
        """At the end every offered candidate is written or paid for by an overflow count."""
        lost = len(self.offered) - self.normals()
        assert self.lost_paid == lost, \
            f"overflow descriptors count {self.lost_paid} lost candidates, {lost} were lost"
        return lost


class TriggerModel:
    """Hold-off per beam and the dump window of each record, with the settings of the
    event's own epoch.

    A queued record ends its beam's hold-off at its sample time plus its epoch's hold-off,
    modulo 2^35. A later trigger is held off when that end still counts and lies 1 to 2^17
    samples after the trigger's sample time. An end no longer counts once the progress has
    passed it, when it lies 2^16 samples or more before the progress or more than 2^18 after
    it. Until the first progress event nothing is passed. Each progress event and each
    decision drop every end that the progress has passed.

    The block checks a passed end at each decision and drops it when its walk reaches the beam.
    Both give the model's outcome unless the progress moves back over the end before the walk,
    so the bench leaves the walk its time before every jump of the progress."""

    def __init__(self, holdoff, dump_pre, dump_post, epochs=None):
        same = {"trigger_holdoff": holdoff, "dump_pre": dump_pre, "dump_post": dump_post}
        self.epochs = epochs if epochs is not None else [same] * 4
        self.end = {}
        self.progress_time = None
        self.holdoff_count = {}

        # Dropped ends, kept to count the triggers that they would have held off
        self.dropped = {}
        self.drops = 0
        self.lapsed = 0

    def record(self, event):
        config = self.epochs[event["epoch"]]
        length = event["sweep"] + config["dump_pre"] + config["dump_post"] + 1
        start = event["sample_time"] - event["sweep"] - config["dump_pre"]
        return {
            "beam": event["beam"], "level": event["level"], "sweep": event["sweep"],
            "sample_time": event["sample_time"], "width": event["width"], "snr": event["snr"],
            "dump_start": start % TIME_MODULUS,
            "dump_length": min(length, (1 << (SWEEP_W + 1)) - 1),
        }

    def progress(self, time):
        """Take a progress event and drop every end that the search has passed."""
        self.progress_time = time
        for beam in list(self.end):
            self.drop_if_passed(beam)

    def drop_if_passed(self, beam):
        if self.progress_time is None:
            return
        ahead = time_difference(self.end[beam], self.progress_time)
        if ahead <= -DROP_BEHIND or ahead > DROP_AHEAD:
            self.dropped[beam] = self.end.pop(beam)
            self.drops += 1

    def offer(self, event, queued=True):
        """Return the record the event makes, or None when the hold-off suppresses it.

        `queued` tells whether a record that passed found room in the queue, because only a
        sent record starts a new hold-off."""
        beam = event["beam"]
        time = event["sample_time"]
        if beam in self.end:
            self.drop_if_passed(beam)
        if beam in self.end and holds(self.end[beam], time):
            self.holdoff_count[beam] = self.holdoff_count.get(beam, 0) + 1
            return None
        if beam in self.dropped and holds(self.dropped[beam], time):
            self.lapsed += 1
        if queued:
            holdoff = self.epochs[event["epoch"]]["trigger_holdoff"]
            self.end[beam] = (time + holdoff) % TIME_MODULUS
            self.dropped.pop(beam, None)
        return self.record(event)

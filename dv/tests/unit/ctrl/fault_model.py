"""Models of the beam states and the coalescing error log, written from the specification."""

MASK32 = 0xFFFF_FFFF

# A searching beam's prime start follows its lookups this many grains behind
FOLLOW_GRAINS = 1 << 30

OFF, PRIME, RUN, QUARANTINE, REJOIN = 0, 1, 2, 3, 4

# Error kinds and units that the models treat specially
ERR_SEQ_JUMP, ERR_STALL = 3, 7
ERR_CORRECTABLE, ERR_UNCORRECTABLE, ERR_READ_RESPONSE = 8, 9, 10
ERR_WRITE_RESPONSE, ERR_REGION = 11, 12
ERR_SCRUB_CORRECTABLE, ERR_SCRUB_UNCORRECTABLE = 18, 19
UNIT_MEM, UNIT_CTRL = 5, 9
CLIENT_FAR = 0
CLIENT_BOXCAR = 1
EVENT_SPAN_MAX = 0xFFFF

COMMAND_QUARANTINE, COMMAND_RELEASE = 1, 2

# Pairs of kind and unit in the order of the specification's open-entry store table. Each pair
# of the first list has one entry per beam, and each of the second one entry for beam 0. Scrub
# finds are never kept.
INGEST, RFI, LADDER, NEAR, FAR, MEM, BOXCAR, CLUSTER, CAND, CTRL = range(10)
LOG_BEAM_PAIRS = [(0, INGEST), (1, INGEST), (2, INGEST), (3, INGEST), (4, INGEST), (5, INGEST),
                  (6, INGEST), (8, INGEST), (9, INGEST), (8, RFI), (9, RFI), (8, LADDER),
                  (9, LADDER), (8, NEAR), (9, NEAR), (12, NEAR), (8, FAR), (9, FAR), (8, MEM),
                  (9, MEM), (10, MEM), (11, MEM), (12, MEM), (8, BOXCAR), (9, BOXCAR),
                  (17, BOXCAR), (8, CLUSTER), (9, CLUSTER), (13, CAND), (14, CAND), (15, CAND),
                  (7, CTRL)]
LOG_PLAIN_PAIRS = [(8, CTRL), (9, CTRL)]


def log_key(kind, unit, beam, beams):
    """Store entry of an event, or None for an event that the store does not keep."""
    if (kind, unit) in LOG_BEAM_PAIRS:
        return LOG_BEAM_PAIRS.index((kind, unit)) * beams + beam
    if (kind, unit) in LOG_PLAIN_PAIRS and beam == 0:
        return len(LOG_BEAM_PAIRS) * beams + LOG_PLAIN_PAIRS.index((kind, unit))
    return None


def signed(value):
    """Read a 32-bit difference as signed."""
    value &= MASK32
    return value - (1 << 32) if value >> 31 else value


class BeamModel:
    """Beam states of the Errors, beam states and configuration section.

    Each beam keeps its enable, quarantine and rejoin flags, a prime start, a stall count,
    the grains of quarantine still to serve and an error count for the current frame.
    """

    def __init__(self, beams):
        self.beams = beams
        self.enabled = [False] * beams
        self.quarantined = [False] * beams
        self.rejoined = [False] * beams
        self.restart = [False] * beams
        self.prime = [0] * beams
        self.stall = [0] * beams
        self.remain = [0] * beams
        self.errors = [0] * beams
        self.error_frame = [None] * beams
        self.frame = 0
        self.delay_log2 = 6
        self.span_grains = 1
        self.stall_grains = 8
        self.quar_grains = 64
        self.err_limit = 16
        self.entered = 0
        self.stalls = []

    def searching(self, beam):
        return self.enabled[beam] and not self.quarantined[beam]

    def commit(self, enable_bits, beams_log2, shape_change, grain):
        """Apply a commit at a frame boundary of grain `grain`."""
        for beam in range(self.beams):
            now = bool(enable_bits >> beam & 1) and beam < (1 << beams_log2)
            primes = now and (shape_change or not self.enabled[beam])
            if not now or primes:
                self.quarantined[beam] = False
                self.rejoined[beam] = False
                self.restart[beam] = False
            if primes:
                self.prime[beam] = grain
            self.enabled[beam] = now

    def frame_tick(self):
        self.frame += 1

    def jump(self, grain):
        """A confirmed sequence jump primes every searching beam at `grain`."""
        for beam in range(self.beams):
            if self.searching(beam):
                self.prime[beam] = grain
                self.rejoined[beam] = False
                self.restart[beam] = False

    def quarantine(self, beam):
        if not self.searching(beam):
            return False
        self.quarantined[beam] = True
        self.restart[beam] = False
        self.stall[beam] = 0
        self.errors[beam] = 0
        self.remain[beam] = self.quar_grains
        self.entered += 1
        return True

    def rejoin(self, beam):
        self.quarantined[beam] = False
        self.rejoined[beam] = True
        self.restart[beam] = True
        self.remain[beam] = 0

    def span(self, beam, grain, missing, complete):
        """Ingest finished one span of the beam."""
        if self.enabled[beam] and self.quarantined[beam]:
            self.stall[beam] = 0
            left = self.remain[beam] - self.span_grains
            self.remain[beam] = max(left, 0)
            if left <= 0 and complete:
                self.rejoin(beam)
        elif self.searching(beam) and missing:
            before = self.stall[beam]
            total = min(before + self.span_grains, 0xFFFF)
            self.stall[beam] = total
            if self.stall_grains and total >= self.stall_grains:
                self.stalls.append((beam, (grain - before) & MASK32, total))
                self.quarantine(beam)
        else:
            self.stall[beam] = 0

    def event(self, kind, unit, beam):
        """An error event reaches the control unit."""
        if kind in (ERR_UNCORRECTABLE, ERR_READ_RESPONSE) and unit != UNIT_CTRL:
            if not self.searching(beam):
                return
            base = self.errors[beam] if self.error_frame[beam] == self.frame else 0
            self.errors[beam] = min(base + 1, 0xFFFF)
            self.error_frame[beam] = self.frame
            if base >= self.err_limit:
                self.quarantine(beam)
        elif kind in (ERR_WRITE_RESPONSE, ERR_REGION):
            self.quarantine(beam)

    def command(self, command, beam):
        if command == COMMAND_QUARANTINE:
            self.quarantine(beam)
        elif command == COMMAND_RELEASE and self.enabled[beam] and self.quarantined[beam]:
            self.rejoin(beam)

    def lookup(self, beam, grain, ingest=True):
        """State and prime start that a lookup of `beam` at `grain` returns."""
        if not self.enabled[beam]:
            return OFF, 0
        if self.quarantined[beam]:
            return QUARANTINE, self.prime[beam]
        prime = self.prime[beam]
        if self.restart[beam]:
            prime = grain
            if ingest:
                self.prime[beam] = grain
                self.restart[beam] = False
        elapsed = signed(grain - prime)
        if ingest and elapsed >= FOLLOW_GRAINS:
            prime = (grain - FOLLOW_GRAINS) & MASK32
            self.prime[beam] = prime
            elapsed = FOLLOW_GRAINS
        if elapsed >= (1 << self.delay_log2) // 2:
            return RUN, prime
        return (REJOIN if self.rejoined[beam] else PRIME), prime


def far_span(kind, unit, detail, delay_log2):
    """Span of a far-engine read error in nsp_mem, D x 2^level input samples in grains of 8,
    or None for any other event."""
    level = detail >> 14
    if unit == UNIT_MEM and kind in (ERR_UNCORRECTABLE, ERR_READ_RESPONSE) \
            and (detail >> 12) & 3 == CLIENT_FAR and level < 3:
        return (1 << (delay_log2 + level)) // 8
    return None


def boxcar_span(kind, unit, detail):
    """Span of a boxcar read error in nsp_mem, the largest an event carries, or None for any
    other event."""
    if unit == UNIT_MEM and kind in (ERR_UNCORRECTABLE, ERR_READ_RESPONSE) \
            and (detail >> 12) & 3 == CLIENT_BOXCAR:
        return EVENT_SPAN_MAX
    return None


class LogModel:
    """The coalescing error log with unlimited open entries and an unlimited queue."""

    def __init__(self, span_max=16, delay_log2=6):
        self.span_max = span_max
        self.delay_log2 = delay_log2
        self.open = {}
        self.closed = []

    def _close(self, key):
        entry = self.open.pop(key)
        self.closed.append(entry)

    def _full(self, entry):
        return entry["last"] - entry["first"] + 1 >= max(self.span_max, 1)

    def event(self, kind, unit, beam, grain, detail, span=0):
        key = (kind, unit, beam)
        widened = far_span(kind, unit, detail, self.delay_log2)
        if widened is None:
            widened = boxcar_span(kind, unit, detail)
        last = grain + (span if widened is None else widened)
        if log_key(kind, unit, beam, 1 << 16) is None:
            self.closed.append({"key": key, "first": grain, "last": last, "count": 1,
                                "detail": detail})
            return
        entry = self.open.get(key)
        if entry is not None and grain > entry["last"] + 1:
            self._close(key)
            entry = None
        if entry is None:
            self.open[key] = {"key": key, "first": grain, "last": last, "count": 1,
                              "detail": detail}
        else:
            entry["count"] = min(entry["count"] + 1, 0xFFFF)
            entry["last"] = max(entry["last"], last)
        if self._full(self.open[key]):
            self._close(key)

    def retire(self, grain):
        """The items leaving nsp_cluster reached `grain`."""
        for key in [key for key, entry in self.open.items() if grain - entry["last"] >= 2]:
            self._close(key)

    def close_all(self):
        """The host closed every open entry."""
        for key in list(self.open):
            self._close(key)

    def by_key(self):
        """Closed entries grouped by key, each group in push order."""
        groups = {}
        for entry in self.closed:
            groups.setdefault(entry["key"], []).append(entry)
        return groups

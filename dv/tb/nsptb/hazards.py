"""Memory model with late write visibility"""

from collections import defaultdict

from .axi_memory import OKAY, AxiMemory

BEAT_BYTES = 64


class HazardMemory(AxiMemory):
    """AxiMemory whose writes become visible only with their write response, and whose reads
    take their data when their address is accepted. Both are legal for an AXI subordinate,
    because nothing orders a read against a write whose response has not been given.

    The model also records every read address that meets a beat with a write still waiting
    for its response (read after write), every write address that meets a beat with a read
    still waiting for its data (write after read), and every write address that meets a beat
    with a write of another ID still waiting for its response (write after write), in the beam
    regions only. Writes of different IDs may complete in either order. The ring's beats are
    left out, because the host reads them straight from the model. For every beat that two
    write IDs share, the shortest time from a write of one ID to a write of the other is
    kept.

    write_delays adds cycles to the write responses of the IDs it names, so that one client's
    writes stay invisible long after another's. The model keeps, for every beat of the beam
    regions, the ID whose write it holds and the cycle and ID of every write that reached it,
    and the writer of every beat that a read takes."""

    def __init__(self, *args, write_delays=None, **kwargs):
        super().__init__(*args, **kwargs)
        self.write_delays = dict(write_delays or {})
        self.owner = {}
        self.writers = defaultdict(list)
        self.read_owners = []
        self.pending_writes = defaultdict(int)
        self.pending_writers = defaultdict(lambda: defaultdict(int))
        self.pending_reads = defaultdict(int)
        self.read_after_write = []
        self.write_after_read = []
        self.write_after_write = []
        self.last_writer = {}
        self.shared_beats = {}
        self._deferring = False

    def _searched(self, address):
        return self.client_of(address).startswith("beam ")

    def _beats(self, burst):
        return [burst.beat_address(beat) // BEAT_BYTES for beat in range(burst.length + 1)]

    def _reset_state(self):
        super()._reset_state()
        self.pending_writes = defaultdict(int)
        self.pending_writers = defaultdict(lambda: defaultdict(int))
        self.pending_reads = defaultdict(int)

    # Take the read data at the address handshake and check it against waiting writes
    def _accept_read(self, cycle):
        super()._accept_read(cycle)
        burst = self.reads[-1]
        burst.snapshot = [self.read_beat(index * BEAT_BYTES) for index in self._beats(burst)]
        for index in self._beats(burst):
            if not self._searched(index * BEAT_BYTES):
                continue
            self.read_owners.append((cycle, index, self.owner.get(index)))
            self.pending_reads[index] += 1
            if self.pending_writes[index]:
                self.read_after_write.append((cycle, burst.id, index * BEAT_BYTES))

    def _next_read_beat(self):
        beat = super()._next_read_beat()
        if beat is None:
            return None
        burst, _, response, last, errors = beat
        return (burst, burst.snapshot[burst.sent], response, last, errors)

    def _complete_read_beat(self):
        burst = self._offered_read[0]
        index = burst.beat_address(burst.sent) // BEAT_BYTES
        if self._searched(index * BEAT_BYTES):
            self.pending_reads[index] -= 1
        super()._complete_read_beat()

    # Hold write data back until the write response
    def _accept_write_address(self, cycle):
        super()._accept_write_address(cycle)
        burst = self.writes[-1]
        for index in self._beats(burst):
            if not self._searched(index * BEAT_BYTES):
                continue
            self.pending_writes[index] += 1
            if self.pending_reads[index]:
                self.write_after_read.append((cycle, burst.id, index * BEAT_BYTES))
            others = [ident for ident, count in self.pending_writers[index].items()
                      if count and ident != burst.id]
            if others:
                self.write_after_write.append((cycle, burst.id, index * BEAT_BYTES))
            self.pending_writers[index][burst.id] += 1
            previous = self.last_writer.get(index)
            if previous is not None and previous[0] != burst.id:
                gap = cycle - previous[1]
                self.shared_beats[index] = min(gap, self.shared_beats.get(index, gap))
            self.last_writer[index] = (burst.id, cycle)

    def _match_writes(self, cycle):
        waiting = len(self.responses)
        self._deferring = True
        try:
            super()._match_writes(cycle)
        finally:
            self._deferring = False

        # Delay the responses of the named IDs
        for burst in list(self.responses)[waiting:]:
            burst.due += self.write_delays.get(burst.id, 0)

    def write_beat(self, address, data):
        if not self._deferring:
            super().write_beat(address, data)

    def _complete_response(self):
        burst = self.current_response
        for beat, (data, response) in enumerate(zip(burst.data, burst.responses)):
            address = burst.beat_address(beat)
            if response == OKAY:
                super().write_beat(address, data)
                if self._searched(address):
                    index = address // BEAT_BYTES
                    self.writers[index].append((self.clock.cycle, burst.id))
                    self.owner[index] = burst.id
            if self._searched(address):
                self.pending_writes[address // BEAT_BYTES] -= 1
                self.pending_writers[address // BEAT_BYTES][burst.id] -= 1
        super()._complete_response()

    def hazard_report(self):
        lines = [f"reads that met a write waiting for its response: {len(self.read_after_write)}",
                 f"writes that met a read waiting for its data: {len(self.write_after_read)}",
                 f"writes that met a write of another ID waiting for its response: "
                 f"{len(self.write_after_write)}"]
        if self.shared_beats:
            lines.append(f"{len(self.shared_beats)} beats written by two IDs, shortest time "
                         f"between them {min(self.shared_beats.values())} cycles")
        for kind, found in (("read after write", self.read_after_write),
                            ("write after read", self.write_after_read),
                            ("write after write", self.write_after_write)):
            for cycle, ident, address in found[:5]:
                lines.append(f"{kind} at cycle {cycle}, id {ident}, beat 0x{address:x}")
        return lines

"""Memory model with region faults"""

from .axi_memory import AxiMemory


class FaultMemory(AxiMemory):
    """AxiMemory that also flips bits in reads of an address range, or answers them with an
    error response, for a number of beats.

    flip_range and fail_range arm a fault on every beat read from [low, high) until `beats`
    such beats have been returned, so a test can corrupt a beam's traffic without knowing its
    addresses. A beat counts against a fault only if the fault was armed when the beat was
    offered, so a fault armed while a beat waits on the read channel does not count that
    beat."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.range_flips = []
        self.range_responses = []
        self.flipped = []
        self.failed = []
        self.written = set()
        self._flipping = []
        self._failing = []

    def flip_range(self, low, high, bits, beats, written_only=False):
        """Flip bits in the next `beats` reads from [low, high). With written_only, only beats
        that the master has written are hit, so the data read are newer than any prime start
        of the run."""
        entry = {"low": low, "high": high, "mask": sum(1 << bit for bit in bits), "left": beats,
                 "written_only": written_only}
        self.range_flips.append(entry)
        return entry

    def fail_range(self, low, high, response, beats, written_only=False):
        """Answer the next `beats` reads from [low, high) with `response`, with written_only as
        in flip_range."""
        entry = {"low": low, "high": high, "response": response, "left": beats,
                 "written_only": written_only}
        self.range_responses.append(entry)
        return entry

    def write_beat(self, address, data):
        self.written.add(address // 64)
        super().write_beat(address, data)

    def _armed(self, entries, address):
        return [entry for entry in entries
                if entry["left"] > 0 and entry["low"] <= address < entry["high"]
                and (not entry["written_only"] or address // 64 in self.written)]

    def _response_for(self, address, reads):
        response = super()._response_for(address, reads)
        if reads:
            self._failing = self._armed(self.range_responses, address)
            for entry in self._failing:
                response = max(response, entry["response"])
        return response

    def _drive_read(self, beat):
        self._flipping = []
        if beat is not None:
            burst, data, response, last, errors = beat
            self._flipping = self._armed(self.range_flips, burst.beat_address(burst.sent))
            for entry in self._flipping:
                data ^= entry["mask"]
            beat = (burst, data, response, last, errors)
        super()._drive_read(beat)

    def _complete_read_beat(self):
        burst = self._offered_read[0]
        address = burst.beat_address(burst.sent)
        for entry in self._flipping:
            entry["left"] -= 1
        if self._flipping:
            self.flipped.append((self.clock.cycle, address, burst.id))
        for entry in self._failing:
            entry["left"] -= 1
        if self._failing:
            self.failed.append((self.clock.cycle, address, burst.id))
        self._flipping = []
        self._failing = []
        super()._complete_read_beat()

"""Memory model with region faults"""

from .axi_memory import AxiMemory


class FaultMemory(AxiMemory):
    """AxiMemory that also flips bits in reads of an address range, for a number of beats.

    flip_range arms a fault on every beat read from [low, high) until `beats` such beats have
    been returned, so a test can corrupt a beam's traffic without knowing its addresses."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.range_flips = []
        self.flipped = []
        self.written = set()

    def flip_range(self, low, high, bits, beats, written_only=False):
        """Flip bits in the next `beats` reads from [low, high). With written_only, only beats
        that the master has written are hit, so the data read are newer than any prime start
        of the run."""
        entry = {"low": low, "high": high, "mask": sum(1 << bit for bit in bits), "left": beats,
                 "written_only": written_only}
        self.range_flips.append(entry)
        return entry

    def write_beat(self, address, data):
        self.written.add(address // 64)
        super().write_beat(address, data)

    def _armed(self, address):
        return [entry for entry in self.range_flips
                if entry["left"] > 0 and entry["low"] <= address < entry["high"]
                and (not entry["written_only"] or address // 64 in self.written)]

    def _drive_read(self, beat):
        if beat is not None:
            burst, data, response, last, errors = beat
            for entry in self._armed(burst.beat_address(burst.sent)):
                data ^= entry["mask"]
            beat = (burst, data, response, last, errors)
        super()._drive_read(beat)

    def _complete_read_beat(self):
        burst = self._offered_read[0]
        address = burst.beat_address(burst.sent)
        armed = self._armed(address)
        for entry in armed:
            entry["left"] -= 1
        if armed:
            self.flipped.append((self.clock.cycle, address, burst.id))
        super()._complete_read_beat()

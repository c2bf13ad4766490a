"""Pace of the far engine behind the item buffer"""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from nsptb.clocking import value_of
from tb_datapath import run_case, run_config

BLOCKED_LIMIT = 0.10


class HandshakeCount:
    """Counts the cycles of one valid and ready pair from its first beat to its last."""

    def __init__(self, dut, prefix):
        self.dut = dut
        self.prefix = prefix
        self.valid = getattr(dut, prefix + "valid")
        self.ready = getattr(dut, prefix + "ready")
        self.cycle = 0
        self.first = None
        self.last = None
        self.beats = 0
        self.blocked = 0
        self.blocked_at_last = 0

    async def run(self):
        while True:
            await FallingEdge(self.dut.clk_i)
            await ReadOnly()
            self.cycle += 1
            if not value_of(self.dut.rst_ni) or not value_of(self.valid):
                continue
            if value_of(self.ready):
                self.beats += 1
                self.first = self.cycle if self.first is None else self.first
                self.last = self.cycle
                self.blocked_at_last = self.blocked
            elif self.first is not None:
                self.blocked += 1

    def share(self):
        """Blocked cycles over the cycles from the first beat to the last."""
        return self.blocked_at_last / (self.last - self.first + 1)

    def report(self, log):
        log.info("%s: %d beats in %d cycles, blocked in %d cycles (%.1f%%)", self.prefix,
                 self.beats, self.last - self.first + 1, self.blocked_at_last,
                 100.0 * self.share())


async def far_pace(dut, beams, channels, delay, grains, seed):
    """Run the main path and count how often the far engine and the boxcar input wait."""
    engine = HandshakeCount(dut, "far_to_boxcar_in_")
    boxcar = HandshakeCount(dut, "far_to_boxcar_")
    cocotb.start_soon(engine.run())
    cocotb.start_soon(boxcar.run())
    await run_case(dut, run_config(beams, channels, delay, seed), grains=grains, seed=seed)
    engine.report(dut._log)
    boxcar.report(dut._log)
    assert engine.beats == boxcar.beats, "the buffer lost or added beats"
    assert engine.share() < BLOCKED_LIMIT, \
        f"far engine blocked in {100.0 * engine.share():.1f}% of its cycles"


@cocotb.test()
async def far_pace_1024_channels(dut):
    """Two beams of 1,024 channels at D = 64, the reduced build's size closest to the top size's
    balance, where the boxcar's rows of an item cost about what the far engine's do."""
    await far_pace(dut, 2, 1024, 64, grains=8, seed=21)

"""AXI4-Stream packet driver"""

import random

from cocotb.triggers import FallingEdge, ReadOnly

from .clocking import value_of


class AxisDriver:
    """Sends packets on s_axis_* with random tvalid gaps and records every accepted beat."""

    def __init__(self, dut, clock, watchdog=None, gap_probability=0.0, seed=1, prefix="s_axis_"):
        self.dut = dut
        self.clock = clock
        self.watchdog = watchdog
        self.gap_probability = gap_probability
        self.random = random.Random(seed)
        self.valid = getattr(dut, prefix + "tvalid_i")
        self.ready = getattr(dut, prefix + "tready_o")
        self.data = getattr(dut, prefix + "tdata_i")
        self.last = getattr(dut, prefix + "tlast_i")
        self.accepted = []
        self.packets = []
        self.aborted = []
        self.valid.value = 0
        self.data.value = 0
        self.last.value = 0

    async def send(self, packets, stream=None):
        for packet in packets:
            if not await self.send_packet(packet):
                return False
            if stream is not None:
                stream.sent.append(packet)
        return True

    async def send_packet(self, packet):
        """Send one packet. Returns False when reset cut it short."""
        for data, last in packet.beats():
            while self.random.random() < self.gap_probability:
                await FallingEdge(self.clock.clk)
                self.valid.value = 0

            # Hold the beat until it is taken
            await FallingEdge(self.clock.clk)
            while True:
                if self.clock.in_reset:
                    self.valid.value = 0
                    self.aborted.append(packet)
                    return False
                self.valid.value = 1
                self.data.value = data
                self.last.value = int(last)
                await ReadOnly()
                ready = value_of(self.ready)
                if ready is None:
                    raise AssertionError(f"tready is X at cycle {self.clock.cycle} with tvalid high")
                if ready:
                    self.accepted.append((self.clock.cycle, data, last))
                    if self.watchdog is not None:
                        self.watchdog.progress("input beat")
                    break
                await FallingEdge(self.clock.clk)
        await FallingEdge(self.clock.clk)
        self.valid.value = 0
        self.last.value = 0
        self.packets.append(packet)
        return True

    async def present(self, data, last, cycles):
        """Hold one beat valid for `cycles` cycles and return the cycles in which it was taken."""
        taken = []
        for _ in range(cycles):
            await FallingEdge(self.clock.clk)
            self.valid.value = 1
            self.data.value = data
            self.last.value = int(last)
            await ReadOnly()
            if value_of(self.ready) != 0:
                taken.append((self.clock.cycle, value_of(self.ready)))
        await FallingEdge(self.clock.clk)
        self.valid.value = 0
        return taken

"""Trigger, row stream and host ring monitors"""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from .clocking import value_of
from .svpackage import nsp_pkg

DESCRIPTOR_BYTES = 64


class TriggerMonitor:
    """Takes trigger records from trig_* with random back-pressure and decodes them."""

    def __init__(self, dut, clock, watchdog=None, ready_probability=1.0, seed=1, reduced=True):
        self.dut = dut
        self.clock = clock
        self.watchdog = watchdog
        self.ready_probability = ready_probability
        self.random = random.Random(seed)
        self.package = nsp_pkg(reduced)
        self.records = []
        self.dut.trig_ready_i.value = 0

    def start(self):
        cocotb.start_soon(self._run())

    async def _run(self):
        waiting = None
        while True:
            await FallingEdge(self.clock.clk)
            ready = not self.clock.in_reset and self.random.random() < self.ready_probability
            self.dut.trig_ready_i.value = int(ready)
            await ReadOnly()
            if self.clock.in_reset:
                waiting = None
                continue
            valid = value_of(self.dut.trig_valid_o)
            if valid is None:
                raise AssertionError(f"trig_valid_o is X at cycle {self.clock.cycle}")
            data = value_of(self.dut.trig_data_o) if valid else None
            if waiting is not None and (not valid or data != waiting):
                raise AssertionError(f"trigger record withdrawn or changed before it was taken "
                                     f"at cycle {self.clock.cycle}")
            waiting = None
            if valid and data is None:
                raise AssertionError(f"trig_data_o has X bits while valid at cycle {self.clock.cycle}")
            if valid and ready:
                record = self.package.decode("trigger_t", data)
                record["cycle"] = self.clock.cycle
                self.records.append(record)
                if self.watchdog is not None:
                    self.watchdog.progress("trigger record")
            elif valid:
                waiting = data


class RowStreamMonitor:
    """Watches far_to_boxcar_valid/ready/data inside nsp_top and decodes row_beat_t."""

    def __init__(self, dut, clock, watchdog=None, reduced=True, prefix="far_to_boxcar_"):
        self.dut = dut
        self.clock = clock
        self.watchdog = watchdog
        self.package = nsp_pkg(reduced)
        self.valid = getattr(dut, prefix + "valid")
        self.ready = getattr(dut, prefix + "ready")
        self.data = getattr(dut, prefix + "data")
        width = len(self.data)
        expected = self.package.widths["row_beat_t"]
        if width != expected:
            raise AssertionError(f"{prefix}data is {width} bits, row_beat_t is {expected}")
        self.beats = []
        self.items = []
        self.listeners = []

    def start(self):
        cocotb.start_soon(self._run())

    async def _run(self):
        current = None
        while True:
            await FallingEdge(self.clock.clk)
            await ReadOnly()
            if self.clock.in_reset:
                current = None
                continue
            if value_of(self.valid) and value_of(self.ready):
                raw = value_of(self.data)
                if raw is None:
                    raise AssertionError(f"row stream data has X bits at cycle {self.clock.cycle}")
                beat = self.package.decode("row_beat_t", raw)
                beat["cycle"] = self.clock.cycle
                self.beats.append(beat)
                if self.watchdog is not None:
                    self.watchdog.progress("row beat")

                # Group beats into items at each header
                if beat["is_header"]:
                    current = {"header": beat["header"], "rows": [], "cycle": beat["cycle"]}
                    self.items.append(current)
                elif current is None:
                    raise AssertionError(f"row beat before any work-item header at cycle "
                                         f"{self.clock.cycle}")
                else:
                    current["rows"].append(beat)
                    if beat["last"]:
                        for listener in self.listeners:
                            listener(current)


class HostRingReader:
    """Consumes descriptors from the host ring in the memory model and advances
    RING_READ_INDEX, as host software would."""

    def __init__(self, registers, memory, clock, base, slots, poll_cycles=200, decode=None,
                 watchdog=None):
        self.registers = registers
        self.memory = memory
        self.clock = clock
        self.base = base
        self.slots = slots
        self.poll_cycles = poll_cycles
        self.decode = decode or (lambda raw: {"raw": raw})
        self.watchdog = watchdog
        self.read_index = 0
        self.descriptors = []
        self.running = False

    async def configure(self):
        await self.registers.write("RING_BASE_LOW", self.base & 0xFFFFFFFF)
        await self.registers.write("RING_BASE_HIGH", self.base >> 32)
        await self.registers.write("RING_SIZE", self.slots)
        await self.registers.write("RING_READ_INDEX", 0)

    def start(self):
        self.running = True
        cocotb.start_soon(self._run())

    async def drain(self):
        """Read every descriptor up to the current write index."""
        write_index = await self.registers.read("RING_WRITE_INDEX")
        taken = 0
        while self.read_index != write_index % self.slots:
            address = self.base + self.read_index * DESCRIPTOR_BYTES
            raw = self.memory.read_beat(address)
            descriptor = self.decode(raw)
            descriptor["slot"] = self.read_index
            descriptor["cycle"] = self.clock.cycle
            self.descriptors.append(descriptor)
            self.read_index = (self.read_index + 1) % self.slots
            taken += 1
        if taken:
            await self.registers.write("RING_READ_INDEX", self.read_index)
            if self.watchdog is not None:
                self.watchdog.progress("host ring descriptors")
        return taken

    async def _run(self):
        while self.running:
            await self.clock.cycles(self.poll_cycles)
            await self.drain()

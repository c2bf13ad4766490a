"""Port activity and memory traffic per grain period"""

from collections import defaultdict

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from nsptb.bringup import BEAT_BYTES, DATA_BASE
from nsptb.clocking import value_of

# Write IDs of the memory port name the client
WRITE_CLIENTS = {0: "far", 1: "boxcar", 2: "cand"}
CLIENTS = ("far", "boxcar", "cand")

# Handshakes of nsp_top as (name, producer, consumer, valid, ready). The far-to-boxcar stream
# at the boxcar's input is the observation point of the specification, the far engine's output
# into the item buffer shows how long the far engine waits, and the others are ports.
HANDSHAKES = (
    ("packet input", "sender", "nsp_ingest", "s_axis_tvalid_i", "s_axis_tready_o"),
    ("far to item buffer", "nsp_fdmt_far", "item buffer", "far_to_boxcar_in_valid",
     "far_to_boxcar_in_ready"),
    ("far to boxcar", "item buffer", "nsp_boxcar", "far_to_boxcar_valid",
     "far_to_boxcar_ready"),
    ("memory read address", "nsp_mem", "memory", "m_axi_arvalid_o", "m_axi_arready_i"),
    ("memory write address", "nsp_mem", "memory", "m_axi_awvalid_o", "m_axi_awready_i"),
    ("memory write data", "nsp_mem", "memory", "m_axi_wvalid_o", "m_axi_wready_i"),
    ("memory read data", "memory", "nsp_mem", "m_axi_rvalid_i", "m_axi_rready_o"),
    ("trigger output", "nsp_cand", "receiver", "trig_valid_o", "trig_ready_i"),
)


class PortMonitor:
    """Counts, per grain period, the cycles of every handshake and the memory beats.

    A handshake's cycle is working when valid and ready are both high, blocked when valid is high
    and ready low, and starved when valid is low. The producer is blocked and the consumer
    starved. Memory beats are taken from the memory model's request log when a request is
    accepted. Writes name their client by ID. Reads carry a tag, so their client follows from
    the address: the boxcar area opens each beam region and the far history follows it.
    """

    def __init__(self, dut, clock, memory, plan, stride, beams, ring_range):
        self.dut = dut
        self.clock = clock
        self.memory = memory
        self.stride = stride
        self.beams = beams
        self.boxcar_beats = sum(plan.boxcar_beats)
        self.ring_range = ring_range
        self.start_cycle = None
        self.period = None
        self.handles = [(getattr(dut, valid), getattr(dut, ready))
                        for _, _, _, valid, ready in HANDSHAKES]
        self.cycles = defaultdict(int)

    def start(self, start_cycle, period):
        """Count from `start_cycle` in windows of `period` cycles, window k for grain k."""
        self.start_cycle = start_cycle
        self.period = period
        cocotb.start_soon(self._run())

    def window_of(self, cycle):
        return int((cycle - self.start_cycle) // self.period)

    async def _run(self):
        while True:
            await FallingEdge(self.clock.clk)
            await ReadOnly()
            if self.clock.in_reset or self.clock.cycle < self.start_cycle:
                continue
            window = self.window_of(self.clock.cycle)
            for index, (valid, ready) in enumerate(self.handles):
                if not value_of(valid):
                    state = "starved"
                elif value_of(ready):
                    state = "working"
                else:
                    state = "blocked"
                self.cycles[(window, index, state)] += 1

    def classify(self, kind, identifier, address):
        """Return (client, beam) of one request, beam None for the host ring."""
        low, high = self.ring_range
        if low <= address < high:
            return "cand", None
        offset = address - DATA_BASE
        beam = offset // self.stride
        if not 0 <= offset or beam >= self.beams:
            raise AssertionError(f"{kind} request at 0x{address:x} outside every region")
        if kind == "write":
            return WRITE_CLIENTS[identifier], beam
        beat = (offset % self.stride) // BEAT_BYTES
        return ("boxcar" if beat < self.boxcar_beats else "far"), beam

    def beats(self):
        """Return {(window, client, kind, beam): beats} from the memory model's request log."""
        table = defaultdict(int)
        for kind, cycle, identifier, address, count in self.memory.request_log:
            if cycle < self.start_cycle:
                continue
            client, beam = self.classify(kind, identifier, address)
            table[(self.window_of(cycle), client, kind, beam)] += count
        return table

    def activity(self, window):
        """Return one row per handshake: name, producer, consumer and the three cycle counts."""
        rows = []
        for index, (name, producer, consumer, _, _) in enumerate(HANDSHAKES):
            counts = [self.cycles[(window, index, state)]
                      for state in ("working", "blocked", "starved")]
            rows.append((name, producer, consumer, *counts))
        return rows

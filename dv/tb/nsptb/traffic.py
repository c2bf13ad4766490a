"""Memory requests and unit occupancy"""

from collections import defaultdict

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from .clocking import value_of
from .svpackage import nsp_pkg

CLIENT_NAMES = {0: "far", 1: "boxcar", 2: "cand"}

# Handshake ports of each client toward nsp_mem: valid, ready and the request
CLIENT_PORTS = {
    "far": ("u_far", "req_valid_o", "req_ready_i", "req_o"),
    "boxcar": ("u_boxcar", "mem_req_valid_o", "mem_req_ready_i", "mem_req_o"),
    "cand": ("u_cand", "mem_req_valid_o", "mem_req_ready_i", "mem_req_o"),
}

# Signals that show a unit holding work: its input valid, or its output valid
UNIT_PORTS = {
    "ingest": ("u_ingest", ("s_axis_tvalid_i", "tile_valid_o")),
    "rfi": ("u_rfi", ("in_valid_i", "out_valid_o")),
    "ladder": ("u_ladder", ("in_valid_i", "out_valid_o")),
    "near": ("u_near", ("in_valid_i", "out_valid_o")),
    "far": ("u_far", ("in_valid_i", "out_valid_o")),
    "boxcar": ("u_boxcar", ("in_valid_i", "out_valid_o")),
    "cluster": ("u_cluster", ("hit_valid_i", "cand_valid_o", "trigger_valid_o")),
}


class TrafficMonitor:
    """Counts memory requests by client and unit occupancy, sampled once a cycle.

    The far engine, the boxcar and nsp_cand tag each request to nsp_mem with its beam, level and
    grain, so beats and read requests add up per client, beam and grain of the work item that
    made them. A unit holds work in a cycle when its input or its output is valid, counted per
    window of cycles from `start`. A unit that waits for memory with neither valid is idle by
    this count, and a unit stalled by the next one is busy. Input stalls are cycles in which
    tvalid is high and tready low.
    """

    def __init__(self, dut, clock, window, start, reduced=True):
        self.dut = dut
        self.clock = clock
        self.window = window
        self.start_cycle = start
        self.package = nsp_pkg(reduced)
        self.ports = {}
        for client, (unit, valid, ready, data) in CLIENT_PORTS.items():
            instance = getattr(dut, unit)
            self.ports[client] = (getattr(instance, valid), getattr(instance, ready),
                                  getattr(instance, data))
        self.units = {}
        for unit, (instance, names) in UNIT_PORTS.items():
            handle = getattr(dut, instance)
            self.units[unit] = [getattr(handle, name) for name in names]
        self.beats = defaultdict(int)
        self.requests = defaultdict(int)
        self.busy = defaultdict(int)
        self.stalls = 0

    def start(self):
        cocotb.start_soon(self._run())

    def window_of(self, cycle):
        return int((cycle - self.start_cycle) // self.window)

    async def _run(self):
        while True:
            await FallingEdge(self.clock.clk)
            await ReadOnly()
            if self.clock.in_reset:
                continue

            # Take the requests handed over this cycle
            for client, (valid, ready, data) in self.ports.items():
                if value_of(valid) and value_of(ready):
                    self._take(client, value_of(data))

            # Count the units that hold work and the input stalls
            if self.clock.cycle < self.start_cycle:
                continue
            window = self.window_of(self.clock.cycle)
            for unit, handles in self.units.items():
                if any(value_of(handle) for handle in handles):
                    self.busy[(unit, window)] += 1
            if value_of(self.dut.s_axis_tvalid_i) and not value_of(self.dut.s_axis_tready_o):
                self.stalls += 1

    def _take(self, client, raw):
        if raw is None:
            raise AssertionError(f"{client} memory request has X bits at cycle {self.clock.cycle}")
        request = self.package.decode("mem_request_t", raw)
        kind = "write" if request["write"] else "read"
        key = (client, kind, request["beam"], request["level"], request["grain"])
        self.beats[key] += request["beats"]
        self.requests[key] += 1

    def total(self, table, client=None, kind=None, beam=None, level=None, grain=None):
        """Sum of beats or requests over the keys that match every given field."""
        wanted = (client, kind, beam, level, grain)
        return sum(value for key, value in table.items()
                   if all(want is None or want == field for want, field in zip(wanted, key)))

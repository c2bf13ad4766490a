"""AXI4 memory model"""

import random
from collections import defaultdict, deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from .clocking import value_of

OKAY, EXOKAY, SLVERR, DECERR = 0, 1, 2, 3
BEAT_BYTES = 64
PAGE_BYTES = 4096
INCR = 1
MASK512 = (1 << 512) - 1
HANDSHAKE_OUTPUTS = ("awvalid_o", "wvalid_o", "arvalid_o", "rready_o", "bready_o")
PAYLOADS = (("aw", ("id", "addr", "len", "size", "burst")),
            ("w", ("data", "strb", "last")),
            ("ar", ("id", "addr", "len", "size", "burst")))


class AxiProtocolError(AssertionError):
    """The master broke an AXI4 rule or a rule of the specification."""


@dataclass
class Burst:
    id: int
    address: int
    length: int
    size: int
    burst: int
    accepted: int
    due: int = 0
    sent: int = 0
    responses: list = field(default_factory=list)
    data: list = field(default_factory=list)

    def beat_address(self, beat):
        return self.address + beat * BEAT_BYTES


@dataclass
class Statistics:
    read_beats: int = 0
    read_bursts: int = 0
    write_beats: int = 0
    write_bursts: int = 0
    read_errors: int = 0
    write_errors: int = 0


class AxiMemory:
    """512-bit AXI4 subordinate with latency, throttling, reordering and fault injection.

    share is the fraction of port peak (one beat per cycle, reads and writes together) that the
    memory grants, with up to `bucket` beats of credit saved while idle.
    """

    def __init__(self, dut, clock, watchdog=None, prefix="m_axi_", latency=300, jitter=32,
                 share=1.0, bucket=16, ready_probability=1.0, reorder=True, write_latency=20,
                 seed=1, max_reads=64, max_burst_beats=None, unique_read_ids=False,
                 require_aligned=True, fill=None, raise_on_violation=True, write_ids=None,
                 ready_after_reset=None):
        self.dut = dut
        self.clock = clock
        self.watchdog = watchdog
        self.prefix = prefix
        self.latency = latency
        self.jitter = jitter
        self.share = share
        self.bucket = bucket
        self.ready_probability = ready_probability
        self.reorder = reorder
        self.write_latency = write_latency
        self.random = random.Random(seed)
        self.max_reads = max_reads
        self.max_burst_beats = max_burst_beats
        self.unique_read_ids = unique_read_ids
        self.require_aligned = require_aligned
        self.fill = fill or (lambda beat_address: 0)
        self.raise_on_violation = raise_on_violation
        self.write_ids = write_ids
        self.ready_after_reset = ready_after_reset
        self.cycles_out_of_reset = 0
        self.violations = []
        self.memory = {}
        self.error_ranges = []
        self.bit_errors = defaultdict(list)
        self.clients = {}
        self.stats = defaultdict(Statistics)
        self.first_request_cycle = None
        self.request_log = []
        self.read_order = []
        self.max_outstanding_reads = 0
        self.tokens = float(bucket)
        self.enabled = True
        self._handles = {}
        self._driven = {}
        self._reset_state()
        self._drive_idle()

    def signal(self, name):
        handle = self._handles.get(name)
        if handle is None:
            handle = self._handles[name] = getattr(self.dut, self.prefix + name)
        return handle

    # Write an input only when its value changes, because a write through the simulator
    # interface costs as much as a cycle of the model
    def _drive(self, name, value):
        if self._driven.get(name) != value:
            self.signal(name).value = value
            self._driven[name] = value

    # Configuration
    def add_client(self, name, low, high):
        self.clients[name] = (low, high)

    def inject_response(self, low, high, response, reads=True, writes=True, count=None):
        self.error_ranges.append({"low": low, "high": high, "response": response,
                                  "reads": reads, "writes": writes, "count": count})

    def flip_bits(self, address, bits, count=1):
        """Flip `bits` of the beat at `address` in the next `count` reads of it."""
        self.bit_errors[address // BEAT_BYTES].append([sum(1 << bit for bit in bits), count])

    def write_beat(self, address, data):
        self.memory[address // BEAT_BYTES] = data & MASK512

    def read_beat(self, address):
        index = address // BEAT_BYTES
        return self.memory[index] if index in self.memory else self.fill(index)

    def client_of(self, address):
        for name, (low, high) in self.clients.items():
            if low <= address < high:
                return name
        return "other"

    def start(self):
        cocotb.start_soon(self._run())

    def _reset_state(self):
        self.reads = []
        self.writes = deque()
        self.write_data = deque()
        self.responses = []
        self.current_read = None
        self.current_response = None
        self.pending = {}
        self._offered_read = None
        self._write_waiting = False
        self._favor_write = False

    def _drive_idle(self):
        for name in ("awready_i", "wready_i", "arready_i", "rvalid_i", "bvalid_i", "rlast_i"):
            self._drive(name, 0)
        for name in ("rid_i", "rdata_i", "rresp_i", "bid_i", "bresp_i"):
            self._drive(name, 0)

    def _sample(self, name):
        return value_of(self.signal(name))

    async def _run(self):
        offers = {"aw": False, "w": False, "ar": False}
        while True:
            await FallingEdge(self.clock.clk)
            in_reset = self.clock.in_reset
            if in_reset:
                self._reset_state()
                self._drive_idle()
                self.pending = {}
                self.cycles_out_of_reset = 0
                offers = {"aw": False, "w": False, "ar": False}
                await ReadOnly()
                names = ["awvalid_o", "wvalid_o", "arvalid_o"]
                if self.ready_after_reset is not None:
                    names += ["rready_o", "bready_o"]
                for name in names:
                    if self._sample(name) != 0:
                        self._violation(f"{self.prefix}{name} is {self._sample(name)} in reset "
                                        f"at cycle {self.clock.cycle}")
                continue
            self.cycles_out_of_reset += 1
            self.tokens = min(self.bucket, self.tokens + self.share)

            # Choose what to offer this cycle
            read_beat = self._next_read_beat()
            held = self._offered_read is not None
            if read_beat is not None and not held and self._write_waiting and self._favor_write \
                    and self.tokens < 2:
                read_beat = None
            spend = 1 if read_beat is not None else 0
            offers["ar"] = self.enabled and self.random.random() < self.ready_probability \
                and self._outstanding_reads() < 4 * self.max_reads
            offers["aw"] = self.enabled and self.random.random() < self.ready_probability
            offers["w"] = self.enabled and self.tokens >= 1 + spend \
                and self.random.random() < self.ready_probability
            self._drive("arready_i", int(offers["ar"]))
            self._drive("awready_i", int(offers["aw"]))
            self._drive("wready_i", int(offers["w"]))
            self._drive_read(read_beat)
            self._drive_response()

            # Sample each handshake signal once
            await ReadOnly()
            levels = {name: self._sample(name) for name in HANDSHAKE_OUTPUTS}
            self._check_known(levels)
            self._check_stable(levels, offers)
            if self.ready_after_reset is not None and \
                    self.cycles_out_of_reset > self.ready_after_reset:
                for name in ("rready_o", "bready_o"):
                    if levels[name] != 1:
                        self._violation(f"{self.prefix}{name} low at cycle {self.clock.cycle}, "
                                        "out of reset")
            cycle = self.clock.cycle
            if levels["arvalid_o"] and offers["ar"]:
                self._accept_read(cycle)
            if levels["awvalid_o"] and offers["aw"]:
                self._accept_write_address(cycle)
            self._write_waiting = bool(levels["wvalid_o"])
            if levels["wvalid_o"] and offers["w"]:
                self._accept_write_data()
                self._favor_write = False
                self._write_waiting = False
            if read_beat is not None and levels["rready_o"]:
                self._complete_read_beat()
                self._offered_read = None
                self._favor_write = True
            if self.current_response is not None and levels["bready_o"]:
                self._complete_response()
            self._match_writes(cycle)

    # Read channel
    def _outstanding_reads(self):
        return len(self.reads) + (1 if self.current_read else 0)

    def _next_read_beat(self):
        if self.current_read is None:
            now = self.clock.cycle
            if not self.reads or min(burst.due for burst in self.reads) > now:
                return None
            oldest = {}
            for burst in self.reads:
                oldest.setdefault(burst.id, burst)
            ready = [burst for burst in oldest.values() if burst.due <= now]
            if not ready:
                return None
            self.current_read = self.random.choice(ready) if self.reorder else \
                min(ready, key=lambda burst: burst.accepted)
            self.reads.remove(self.current_read)
            self.read_order.append(self.current_read)
        if self.tokens < 1:
            return None
        burst = self.current_read
        address = burst.beat_address(burst.sent)
        data = self.read_beat(address)
        errors = self.bit_errors.get(address // BEAT_BYTES)
        response = self._response_for(address, reads=True)
        return (burst, data, response, burst.sent == burst.length, errors)

    def _drive_read(self, beat):
        if beat is None:
            self._drive("rvalid_i", 0)
            self._drive("rlast_i", 0)
            self._offered_read = None
            return
        burst, data, response, last, errors = beat
        if errors:
            for entry in errors:
                if entry[1] > 0:
                    data ^= entry[0]
        self._drive("rvalid_i", 1)
        self._drive("rid_i", burst.id)
        self._drive("rdata_i", data)
        self._drive("rresp_i", response)
        self._drive("rlast_i", int(last))
        self._offered_read = beat

    def _complete_read_beat(self):
        burst, _, response, last, errors = self._offered_read
        if errors:
            for entry in errors:
                entry[1] -= 1
            errors[:] = [entry for entry in errors if entry[1] > 0]
        self._consume_response(burst.beat_address(burst.sent), reads=True)
        self.tokens -= 1
        stats = self.stats[self.client_of(burst.address)]
        stats.read_beats += 1
        stats.read_errors += int(response != OKAY)
        burst.responses.append(response)
        burst.sent += 1
        if self.watchdog is not None:
            self.watchdog.progress("memory read beat")
        if last:
            self.current_read = None

    def _accept_read(self, cycle):
        burst = Burst(self._sample("arid_o"), self._sample("araddr_o"), self._sample("arlen_o"),
                      self._sample("arsize_o"), self._sample("arburst_o"), cycle)
        self._check_burst(burst, "AR")
        if self.unique_read_ids and any(other.id == burst.id for other in self._all_reads()):
            self._violation(f"AR id {burst.id} reused while outstanding at cycle {cycle}")
        burst.due = cycle + self.latency + self.random.randint(0, self.jitter)
        self.reads.append(burst)
        if self._outstanding_reads() > self.max_reads:
            self._violation(f"{self._outstanding_reads()} reads outstanding, "
                                   f"limit {self.max_reads}")
        self.max_outstanding_reads = max(self.max_outstanding_reads, self._outstanding_reads())
        self.stats[self.client_of(burst.address)].read_bursts += 1
        self._log_request("read", burst)

    def _all_reads(self):
        return self.reads + ([self.current_read] if self.current_read else [])

    # Write channels
    def _accept_write_address(self, cycle):
        burst = Burst(self._sample("awid_o"), self._sample("awaddr_o"), self._sample("awlen_o"),
                      self._sample("awsize_o"), self._sample("awburst_o"), cycle)
        self._check_burst(burst, "AW")
        if self.write_ids is not None and burst.id not in self.write_ids:
            self._violation(f"AW id {burst.id} at cycle {cycle} is not a client ID")
        self.writes.append(burst)
        self.stats[self.client_of(burst.address)].write_bursts += 1
        self._log_request("write", burst)

    def _accept_write_data(self):
        strobe = self._sample("wstrb_o")
        data = self._sample("wdata_o")
        last = self._sample("wlast_o")
        if strobe != (1 << 64) - 1:
            self._violation(f"wstrb 0x{strobe if strobe is not None else 0:x} is not all ones "
                                   f"at cycle {self.clock.cycle}")
        self.write_data.append((data, last))
        self.tokens -= 1
        if self.watchdog is not None:
            self.watchdog.progress("memory write beat")

    def _match_writes(self, cycle):
        while self.writes and self.write_data:
            burst = self.writes[0]
            data, last = self.write_data.popleft()
            beat = len(burst.data)
            expected_last = beat == burst.length
            if bool(last) != expected_last:
                self._violation(f"wlast {last} on beat {beat} of a {burst.length + 1}-beat "
                                       f"burst to 0x{burst.address:x}")
            address = burst.beat_address(beat)
            response = self._response_for(address, reads=False)
            self._consume_response(address, reads=False)
            if response == OKAY:
                self.write_beat(address, data)
            burst.data.append(data)
            burst.responses.append(response)
            self.stats[self.client_of(burst.address)].write_beats += 1
            if expected_last:
                self.writes.popleft()
                burst.due = cycle + self.write_latency + self.random.randint(0, self.jitter)
                self.responses.append(burst)
                stats = self.stats[self.client_of(burst.address)]
                stats.write_errors += int(max(burst.responses) != OKAY)

    def _drive_response(self):
        if self.current_response is None and self.responses:
            now = self.clock.cycle
            oldest = {}
            for burst in self.responses:
                oldest.setdefault(burst.id, burst)
            ready = [burst for burst in oldest.values() if burst.due <= now]
            if ready:
                self.current_response = self.random.choice(ready) if self.reorder else ready[0]
                self.responses.remove(self.current_response)
        if self.current_response is None:
            self._drive("bvalid_i", 0)
            return
        self._drive("bvalid_i", 1)
        self._drive("bid_i", self.current_response.id)
        self._drive("bresp_i", max(self.current_response.responses))

    def _complete_response(self):
        self.current_response = None
        if self.watchdog is not None:
            self.watchdog.progress("memory write response")

    # Fault injection
    def _response_for(self, address, reads):
        response = OKAY
        for entry in self.error_ranges:
            selected = entry["reads"] if reads else entry["writes"]
            if selected and entry["low"] <= address < entry["high"] and entry["count"] != 0:
                response = max(response, entry["response"])
        return response

    def _consume_response(self, address, reads):
        for entry in self.error_ranges:
            selected = entry["reads"] if reads else entry["writes"]
            if selected and entry["low"] <= address < entry["high"] and entry["count"]:
                entry["count"] -= 1

    # Protocol checks
    def _check_burst(self, burst, channel):
        where = f"{channel} id {burst.id} address 0x{burst.address:x} at cycle {burst.accepted}"
        if None in (burst.id, burst.address, burst.length, burst.size, burst.burst):
            self._violation(f"{where}: X or Z on the address channel")
            return
        if burst.size != 6:
            self._violation(f"{where}: size {burst.size}, expected 6 (64 bytes)")
        if burst.burst != INCR:
            self._violation(f"{where}: burst type {burst.burst}, expected INCR")
        if self.require_aligned and burst.address % BEAT_BYTES:
            self._violation(f"{where}: address not aligned to a beat")
        if burst.address % PAGE_BYTES + (burst.length + 1) * BEAT_BYTES > PAGE_BYTES:
            self._violation(f"{where}: {burst.length + 1} beats cross a 4 KB boundary")
        if self.max_burst_beats is not None and burst.length + 1 > self.max_burst_beats:
            self._violation(f"{where}: {burst.length + 1} beats, limit {self.max_burst_beats}")

    def _violation(self, text):
        self.violations.append(text)
        self.dut._log.error("AXI check: %s", text)
        if self.raise_on_violation:
            raise AxiProtocolError(text)

    def _check_known(self, levels):
        for name in HANDSHAKE_OUTPUTS:
            if levels[name] is None:
                self._violation(f"{self.prefix}{name} is X or Z at cycle {self.clock.cycle} "
                                       "outside reset")

    # Read a payload only while its valid is high or a held transfer waits on it, because the
    # write data alone is 512 bits and costs more to read than the rest of the cycle
    def _check_stable(self, levels, offers):
        now = {}
        for channel, fields in PAYLOADS:
            valid = levels[f"{channel}valid_o"]
            previous = self.pending.get(channel)
            if not valid and previous is None:
                now[channel] = None
                continue
            payload = tuple(self._sample(f"{channel}{name}_o") for name in fields)
            if previous is not None:
                if not valid:
                    self._violation(f"{channel}valid dropped before its handshake at cycle "
                                           f"{self.clock.cycle}")
                if payload != previous:
                    self._violation(f"{channel} payload changed while waiting for ready at "
                                           f"cycle {self.clock.cycle}")
            now[channel] = payload if valid else None
        self._waiting = now
        self.pending = {channel: payload for channel, payload in now.items()
                        if payload is not None and not offers[channel]}

    def _log_request(self, kind, burst):
        if self.first_request_cycle is None:
            self.first_request_cycle = burst.accepted
        self.request_log.append((kind, burst.accepted, burst.id, burst.address, burst.length + 1))
        if self.watchdog is not None:
            self.watchdog.progress(f"memory {kind} request")

    def report(self):
        lines = []
        for name, stats in sorted(self.stats.items()):
            lines.append(f"{name}: reads {stats.read_bursts} bursts {stats.read_beats} beats, "
                         f"writes {stats.write_bursts} bursts {stats.write_beats} beats, "
                         f"errors {stats.read_errors} read {stats.write_errors} write")
        lines.append(f"most reads outstanding {self.max_outstanding_reads}")
        return lines

"""Memory port bench: AXI4 slave model, client drivers and the expected-data model."""

import collections
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly, Timer

# Build geometry of the reduced build
BEAM_W = 2
CLIENTS = 3
FAR, BOXCAR, CAND = 0, 1, 2

# Cycles per beat of the ring's fixed share, parameter RingInterval of nsp_mem
RING_INTERVAL = 256
CLIENT_NAMES = ("far", "boxcar", "cand")
BEAT_BYTES = 64
PAGE_BEATS = 64
MAX_BURST = 16
READ_TAGS = 64
DATA_BITS = 448
EPOCHS = 4
ADDR_W = 40

# Response codes
OKAY, SLVERR, DECERR = 0, 2, 3
STATUS_OKAY, STATUS_CORRECTED, STATUS_POISON = 0, 1, 2

# Error kinds and unit
ERR_CORRECTABLE, ERR_UNCORRECTABLE = 8, 9
ERR_READ_RESPONSE, ERR_WRITE_RESPONSE, ERR_REGION = 10, 11, 12
UNIT_MEM = 5

# Request field layout, least significant first
REQUEST_FIELDS = (("epoch", 2), ("grain", 32), ("level", 2), ("beam", BEAM_W), ("beats", 5),
                  ("beat_addr", 34), ("stale", 1), ("search", 1), ("raw", 1), ("write", 1),
                  ("client", 2))
REQUEST_W = sum(width for _, width in REQUEST_FIELDS)
WRITE_W = 513
READ_W = 515
EVENT_W = 5 + 4 + BEAM_W + 32 + 16
STATS_W = 128


def hsiao_columns():
    """Data columns of the (72,64) Hsiao code: weight-3 values in order, then rotations of 0x1F."""
    columns = [value for value in range(256) if bin(value).count("1") == 3]
    rotated = 0x1F
    for _ in range(8):
        columns.append(rotated)
        rotated = ((rotated << 1) | (rotated >> 7)) & 0xFF
    return columns


COLUMNS = hsiao_columns()
ROW_MASKS = [sum(1 << bit for bit in range(64) if COLUMNS[bit] >> check & 1) for check in range(8)]


def check_byte(word):
    """Return the eight check bits of one 64-bit granule."""
    return sum((bin(word & ROW_MASKS[check]).count("1") & 1) << check for check in range(8))


def encode_beat(data):
    """Place seven granules and their check bytes in a 512-bit beat."""
    beat = data & ((1 << DATA_BITS) - 1)
    for granule in range(7):
        beat |= check_byte((data >> (64 * granule)) & (2**64 - 1)) << (DATA_BITS + 8 * granule)
    return beat


def granule_of_bit(bit):
    """Return the granule that a beat bit belongs to, or None for the spare byte."""
    if bit < DATA_BITS:
        return bit // 64
    if bit < DATA_BITS + 56:
        return (bit - DATA_BITS) // 8
    return None


def pack(fields, layout):
    value = 0
    shift = 0
    for name, width in layout:
        value |= (fields[name] & ((1 << width) - 1)) << shift
        shift += width
    return value


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


class Request:
    """One client burst with its data and the outcome the model expects."""

    def __init__(self, client, write, beat_addr, beats, beam=0, level=0, grain=0, data=None,
                 stale=False, epoch=0, unordered=False):
        self.client = client
        self.write = write
        self.raw = client == CAND
        self.search = not self.raw
        self.beat_addr = beat_addr
        self.beats = beats
        self.beam = beam
        self.level = level
        self.grain = grain
        self.data = data or []
        self.stale = stale
        self.epoch = epoch
        self.unordered = unordered

    def word(self):
        return pack({"epoch": self.epoch, "grain": self.grain, "level": self.level, "beam": self.beam,
                     "beats": self.beats, "beat_addr": self.beat_addr,
                     "stale": int(self.stale), "search": int(self.search), "raw": int(self.raw),
                     "write": int(self.write), "client": self.client}, REQUEST_FIELDS)


class Slave:
    """AXI4 slave with a fixed read latency, out-of-order IDs, throttling and error injection."""

    def __init__(self, rng, latency=300, share=1.0, ready_rate=0.8, write_latency=40):
        self.rng = rng
        self.latency = latency
        self.share = share
        self.ready_rate = ready_rate
        self.write_latency = write_latency
        self.memory = {}
        self.read_errors = {}
        self.write_errors = {}
        self.flips = collections.defaultdict(int)
        self.reset()

    def reset(self):
        self.cycle = 0
        self.reads = []
        self.read_ids = set()
        self.tokens = 0.0
        self.write_addresses = collections.deque()
        self.write_address_count = 0
        self.write_beats = collections.deque()
        self.responses = collections.defaultdict(collections.deque)
        self.current_response = None
        self.current_read = None
        self.max_outstanding = 0
        self.accepted = 0
        self.newest_done = 0
        self.out_of_order = 0
        self.read_beats = 0
        self.r_cycles = []
        self.errors = []

    def fail(self, text):
        self.errors.append(f"cycle {self.cycle}: {text}")

    def outstanding(self):
        return len(self.read_ids)

    def check_burst(self, kind, address, length, size, burst):
        if size != 6 or burst != 1:
            self.fail(f"{kind} size {size} burst {burst}")
        if address % BEAT_BYTES:
            self.fail(f"{kind} address {address:#x} not beat aligned")
        first = address // BEAT_BYTES
        if first // PAGE_BEATS != (first + length) // PAGE_BEATS:
            self.fail(f"{kind} at {address:#x} length {length + 1} crosses 4 KB")

    def accept_read(self, arid, address, length, size, burst):
        self.check_burst("AR", address, length, size, burst)
        if arid in self.read_ids:
            self.fail(f"AR ID {arid} reused while outstanding")
        self.read_ids.add(arid)
        self.max_outstanding = max(self.max_outstanding, len(self.read_ids))
        due = self.cycle + self.latency + self.rng.randrange(0, 40)
        self.accepted += 1
        self.reads.append({"id": arid, "beat": address // BEAT_BYTES, "left": length + 1,
                           "due": due, "order": self.accepted})

    def next_read_beat(self):
        """Pick a due transaction, interleaving IDs at random, or None."""
        self.tokens = min(self.tokens + self.share, 2.0)
        if self.tokens < 1.0:
            return None
        due = [read for read in self.reads if read["due"] <= self.cycle]
        if not due:
            return None
        self.tokens -= 1.0

        # Usually finish the burst in progress; otherwise interleave one of the four oldest due IDs
        if self.current_read in due and self.rng.random() < 0.85:
            read = self.current_read
        else:
            due.sort(key=lambda entry: entry["due"])
            read = self.rng.choice(due[:4])
        self.current_read = read
        beat = read["beat"]
        data = (self.memory.get(beat, 0) ^ self.flips.get(beat, 0))
        resp = self.read_errors.get(beat, OKAY)
        read["beat"] += 1
        read["left"] -= 1
        return read, data, resp

    def finish_read_beat(self, read):
        self.read_beats += 1
        self.r_cycles.append(self.cycle)
        if read["left"] == 0:
            if read["order"] < self.newest_done:
                self.out_of_order += 1
            self.newest_done = max(self.newest_done, read["order"])
            self.reads.remove(read)
            self.read_ids.discard(read["id"])

    def complete_writes(self):
        """Write a burst once its address and all its beats are in."""
        while self.write_addresses:
            awid, address, length = self.write_addresses[0]
            if len(self.write_beats) < length + 1:
                return
            self.write_addresses.popleft()
            first = address // BEAT_BYTES
            resp = OKAY
            for index in range(length + 1):
                data, strobe, last = self.write_beats.popleft()
                if strobe != (1 << 64) - 1:
                    self.fail(f"W strobe {strobe:#x}")
                if last != (index == length):
                    self.fail(f"W last {last} on beat {index} of {length + 1}")
                resp = max(resp, self.write_errors.get(first + index, OKAY))
                self.memory[first + index] = data
            due = self.cycle + self.write_latency + self.rng.randrange(0, 30)
            self.responses[awid].append((due, resp))


class Env:
    """Drive the memory port's clients and slave, and check every client's results."""

    def __init__(self, dut, seed, latency=300, share=1.0, read_ready=0.8,
                 data_base=0x1000_0000, beam_stride=0x10_0000):
        self.dut = dut
        self.rng = random.Random(seed)
        self.slave = Slave(self.rng, latency=latency, share=share)
        self.read_ready = read_ready
        self.data_base = data_base
        self.beam_stride = beam_stride
        self.regions = [(data_base, beam_stride)] * EPOCHS
        self.request_rate = 0.9
        self.write_rate = 0.9
        self.init_busy = 0
        self.cycle = 0
        self.errors = []
        self.reset_model()

    def reset_model(self):
        self.pending = [collections.deque() for _ in range(CLIENTS)]
        self.write_queue = [collections.deque() for _ in range(CLIENTS)]
        self.expected_reads = [collections.deque() for _ in range(CLIENTS)]
        self.expected_responses = [collections.deque() for _ in range(CLIENTS)]
        self.expected_events = collections.Counter()
        self.seen_events = collections.Counter()
        self.model_stats = [[0, 0, 0, 0] for _ in range(CLIENTS)]
        self.checked_beats = 0
        self.checked_responses = 0
        self.logical = {}
        self.handshakes = {}
        self.r_beat = None
        self.offered = [False] * CLIENTS
        self.write_offered = [False] * CLIENTS

    # Model

    def set_region(self, epoch, data_base, beam_stride):
        """Give one epoch its own data base and beam stride; call before start()."""
        self.regions[epoch] = (data_base, beam_stride)

    def bus_beat(self, request):
        if request.search:
            return self.regions[request.epoch][0] // BEAT_BYTES + request.beat_addr
        return request.beat_addr

    def violates(self, request):
        if request.beats < 1 or request.beats > MAX_BURST:
            return True
        if request.beat_addr % PAGE_BEATS + request.beats > PAGE_BEATS:
            return True
        if not request.search:
            return False
        data_base, beam_stride = self.regions[request.epoch]
        low = data_base + request.beam * beam_stride
        start = data_base + request.beat_addr * BEAT_BYTES
        return start < low or start + request.beats * BEAT_BYTES > low + beam_stride

    def detail(self, granules, resp, client, level):
        return granules | resp << 7 | client << 12 | level << 14

    def event(self, kind, request, detail):
        self.expected_events[(kind, request.beam, request.grain, detail)] += 1

    def add(self, request):
        """Queue a request and work out what each port must show for it."""
        client = request.client
        bad = self.violates(request)
        if request.search and bad:
            self.event(ERR_REGION, request, self.detail(0, 0, client, request.level))
        stats = self.model_stats[client]
        first = self.bus_beat(request)
        if request.write:
            for index, data in enumerate(request.data):
                self.write_queue[client].append((data, index == request.beats - 1))
            ok = not bad
            if not bad:
                stats[2] += 1
                stats[3] += request.beats
                resp = max(self.slave.write_errors.get(first + index, OKAY)
                           for index in range(request.beats))
                if resp != OKAY:
                    ok = False
                    if request.search:
                        self.event(ERR_WRITE_RESPONSE, request,
                                   self.detail(0, resp, client, request.level))
                else:
                    for index, data in enumerate(request.data):
                        self.logical[first + index] = data
            self.expected_responses[client].append(ok)
        else:
            if not bad:
                stats[0] += 1
                stats[1] += request.beats
            for index in range(request.beats):
                last = index == request.beats - 1
                self.expected_reads[client].append(self.expect_beat(request, first + index,
                                                                    bad, last))
        self.pending[client].append(request)

    def expect_beat(self, request, beat, bad, last):
        client = request.client
        if bad:
            return (0, STATUS_POISON, last)
        resp = self.slave.read_errors.get(beat, OKAY)
        data = self.logical.get(beat, 0)
        if request.raw:
            if resp != OKAY:
                return (data, STATUS_POISON, last)
            return (data, STATUS_OKAY, last)
        if resp != OKAY:
            self.event(ERR_READ_RESPONSE, request, self.detail(0, resp, client, request.level))
            return (0, STATUS_POISON, last)
        if request.stale:
            return (None, STATUS_OKAY, last)
        flips = self.slave.flips.get(beat, 0)
        per_granule = collections.Counter(granule_of_bit(bit) for bit in range(512)
                                          if flips >> bit & 1)
        per_granule.pop(None, None)
        double = sum(1 << granule for granule, count in per_granule.items() if count >= 2)
        single = sum(1 << granule for granule, count in per_granule.items() if count == 1)
        if double:
            self.event(ERR_UNCORRECTABLE, request, self.detail(double, 0, client, request.level))
            return (0, STATUS_POISON, last)

        # Leave the data of a read that races a write of the same beat unchecked
        if request.unordered:
            data = None
        if single:
            self.event(ERR_CORRECTABLE, request, self.detail(single, 0, client, request.level))
            return (data, STATUS_CORRECTED, last)
        return (data, STATUS_OKAY, last)

    def preload(self, beat, data, raw=False):
        """Store a beat in the slave as a client would have written it."""
        self.slave.memory[beat] = data if raw else encode_beat(data)
        self.logical[beat] = data

    # Cycle loop

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        self.idle_inputs()
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.loop())

    def idle_inputs(self):
        dut = self.dut
        config_w = len(dut.configs_i) // EPOCHS
        configs = 0
        for epoch, (data_base, beam_stride) in enumerate(self.regions):
            configs |= (data_base << ADDR_W | beam_stride) << (config_w * epoch)
        dut.configs_i.value = configs
        for name in ("init_busy_i", "req_valid_i", "req_i", "write_valid_i",
                     "write_i", "read_ready_i", "error_ready_i", "m_axi_awready_i",
                     "m_axi_wready_i", "m_axi_bvalid_i", "m_axi_bid_i", "m_axi_bresp_i",
                     "m_axi_arready_i", "m_axi_rvalid_i", "m_axi_rid_i", "m_axi_rdata_i",
                     "m_axi_rresp_i", "m_axi_rlast_i"):
            getattr(dut, name).value = 0

    async def reset(self, cycles=4, on_release=None):
        """Pulse the reset with traffic in flight; the slave and the model reset with it.

        on_release queues traffic in the cycle the reset ends, so requests are valid in the
        first cycle after reset.
        """
        self.reset_done = Event()
        self.reset_left = cycles
        self.on_release = on_release
        await self.reset_done.wait()

    async def loop(self):
        dut = self.dut
        self.reset_left = 0
        resetting = False
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            self.slave.cycle += 1
            if self.reset_left and not resetting:
                resetting = True
                dut.rst_ni.value = 0
            if resetting:
                self.idle_inputs()
                self.handshakes = {}
                self.r_beat = None
                self.reset_left -= 1
                if self.reset_left:
                    continue
                resetting = False
                self.slave.reset()
                self.reset_model()
                if self.on_release:
                    self.on_release()
                dut.rst_ni.value = 1
                self.reset_done.set()
            self.commit()
            self.drive()
            await ReadOnly()
            self.sample()

    def drive(self):
        dut = self.dut
        rng = self.rng
        slave = self.slave
        dut.init_busy_i.value = self.init_busy

        # Requests and write data
        valid = 0
        word = 0
        stale = 0
        write_valid = 0
        write_word = 0
        for client in range(CLIENTS):
            # Hold a valid request or beat until it is accepted
            if self.pending[client] and (self.offered[client] or rng.random() < self.request_rate):
                self.offered[client] = True
                request = self.pending[client][0]
                valid |= 1 << client
                word |= request.word() << (REQUEST_W * client)
            if self.write_queue[client] and (self.write_offered[client]
                                             or rng.random() < self.write_rate):
                self.write_offered[client] = True
                data, last = self.write_queue[client][0]
                write_valid |= 1 << client
                write_word |= (data << 1 | int(last)) << (WRITE_W * client)
        dut.req_valid_i.value = valid
        dut.req_i.value = word
        dut.write_valid_i.value = write_valid
        dut.write_i.value = write_word
        dut.read_ready_i.value = sum(int(rng.random() < self.read_ready) << client
                                     for client in range(CLIENTS))
        dut.error_ready_i.value = int(rng.random() < 0.7)

        # Slave ready signals
        dut.m_axi_arready_i.value = int(rng.random() < slave.ready_rate)
        dut.m_axi_awready_i.value = int(rng.random() < slave.ready_rate)
        dut.m_axi_wready_i.value = int(rng.random() < slave.ready_rate)

        # Write response
        if slave.current_response is None:
            due_ids = [awid for awid, queue in slave.responses.items()
                       if queue and queue[0][0] <= slave.cycle]
            if due_ids:
                awid = rng.choice(due_ids)
                slave.current_response = (awid, slave.responses[awid].popleft()[1])
        if slave.current_response is not None:
            dut.m_axi_bvalid_i.value = 1
            dut.m_axi_bid_i.value = slave.current_response[0]
            dut.m_axi_bresp_i.value = slave.current_response[1]
        else:
            dut.m_axi_bvalid_i.value = 0

        # Read data, which the design must accept on every cycle
        picked = slave.next_read_beat()
        self.r_beat = picked
        if picked:
            read, data, resp = picked
            dut.m_axi_rvalid_i.value = 1
            dut.m_axi_rid_i.value = read["id"]
            dut.m_axi_rdata_i.value = data
            dut.m_axi_rresp_i.value = resp
            dut.m_axi_rlast_i.value = int(read["left"] == 0)
        else:
            dut.m_axi_rvalid_i.value = 0

    def sample(self):
        dut = self.dut
        hs = {}
        value = lambda signal: int(signal.value)
        hs["req"] = value(dut.req_valid_i) & value(dut.req_ready_o)
        hs["write"] = value(dut.write_valid_i) & value(dut.write_ready_o)
        hs["read"] = value(dut.read_valid_o) & value(dut.read_ready_i)
        if hs["read"]:
            hs["read_data"] = value(dut.read_o)
        hs["response"] = value(dut.response_valid_o)
        if hs["response"]:
            hs["response_data"] = value(dut.response_o)
        if value(dut.error_valid_o) and value(dut.error_ready_i):
            hs["error"] = value(dut.error_o)
        if value(dut.m_axi_arvalid_o) and value(dut.m_axi_arready_i):
            hs["ar"] = (value(dut.m_axi_arid_o), value(dut.m_axi_araddr_o),
                        value(dut.m_axi_arlen_o), value(dut.m_axi_arsize_o),
                        value(dut.m_axi_arburst_o))
        if value(dut.m_axi_awvalid_o) and value(dut.m_axi_awready_i):
            hs["aw"] = (value(dut.m_axi_awid_o), value(dut.m_axi_awaddr_o),
                        value(dut.m_axi_awlen_o), value(dut.m_axi_awsize_o),
                        value(dut.m_axi_awburst_o))
        if value(dut.m_axi_wvalid_o) and value(dut.m_axi_wready_i):
            hs["w"] = (value(dut.m_axi_wdata_o), value(dut.m_axi_wstrb_o),
                       value(dut.m_axi_wlast_o))
        if value(dut.m_axi_bvalid_i):
            hs["b"] = value(dut.m_axi_bready_o)
        if self.r_beat:
            hs["r"] = value(dut.m_axi_rready_o)
        if self.init_busy and (value(dut.m_axi_arvalid_o) or value(dut.m_axi_awvalid_o)):
            self.fail("address issued while init_busy_i is high")
        self.handshakes = hs

    def fail(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"cycle {self.cycle}: {text}")

    def commit(self):
        """Apply the transfers that completed at the last rising edge."""
        hs = self.handshakes
        slave = self.slave
        for client in range(CLIENTS):
            if hs.get("req", 0) >> client & 1:
                self.pending[client].popleft()
                self.offered[client] = False
            if hs.get("write", 0) >> client & 1:
                self.write_queue[client].popleft()
                self.write_offered[client] = False
            if hs.get("read", 0) >> client & 1:
                self.check_read(client, field(hs["read_data"], READ_W * client, READ_W))
            if hs.get("response", 0) >> client & 1:
                self.check_response(client, hs["response_data"] >> client & 1)
        if "error" in hs:
            event = hs["error"]
            key = (field(event, 54, 5), field(event, 48, BEAM_W), field(event, 16, 32),
                   field(event, 0, 16))
            if field(event, 50, 4) != UNIT_MEM:
                self.fail(f"event unit {field(event, 50, 4)}")
            self.seen_events[key] += 1
        if "ar" in hs:
            slave.accept_read(*hs["ar"])
        if "aw" in hs:
            awid, address, length, size, burst = hs["aw"]
            slave.check_burst("AW", address, length, size, burst)
            slave.write_addresses.append((awid, address, length))
            slave.write_address_count += 1
        if "w" in hs:
            slave.write_beats.append(hs["w"])
        slave.complete_writes()
        if "b" in hs:
            if not hs["b"]:
                self.fail("B refused")
        if "b" in hs and hs["b"]:
            slave.current_response = None
        if self.r_beat:
            if not hs.get("r", 0):
                self.fail("R beat refused")
            slave.finish_read_beat(self.r_beat[0])
            self.r_beat = None

    def check_read(self, client, word):
        name = CLIENT_NAMES[client]
        if not self.expected_reads[client]:
            self.fail(f"{name} read beat with nothing outstanding")
            return
        data, status, last = self.expected_reads[client].popleft()
        got_data = word >> 3
        got_status = field(word, 1, 2)
        got_last = word & 1
        if got_status != status or got_last != int(last):
            self.fail(f"{name} read status {got_status} last {got_last}, "
                      f"expected {status} {int(last)}")
        elif data is not None and got_data != data:
            self.fail(f"{name} read data {got_data:#x}, expected {data:#x}")
        self.checked_beats += 1

    def check_response(self, client, okay):
        name = CLIENT_NAMES[client]
        if not self.expected_responses[client]:
            self.fail(f"{name} write response with no write outstanding")
            return
        expected = self.expected_responses[client].popleft()
        if okay != int(expected):
            self.fail(f"{name} write response {okay}, expected {int(expected)}")
        self.checked_responses += 1

    # Test helpers

    def busy(self):
        return (any(self.pending) or any(self.write_queue) or any(self.expected_reads)
                or any(self.expected_responses)
                or sum(self.expected_events.values()) != sum(self.seen_events.values()))

    async def drain(self, limit=60000):
        """Run until every expected result has arrived. The limit grows by the ring's interval
        for every queued beat of nsp_cand, because the ring's share spaces its grants."""
        limit += RING_INTERVAL * sum(request.beats for request in self.pending[CAND])
        start = self.cycle
        while self.busy():
            if self.cycle - start > limit:
                self.fail(f"timeout with reads {[len(q) for q in self.expected_reads]} "
                          f"responses {[len(q) for q in self.expected_responses]} "
                          f"requests {[len(q) for q in self.pending]} "
                          f"events {sum(self.seen_events.values())} of "
                          f"{sum(self.expected_events.values())}")
                break
            await FallingEdge(self.dut.clk_i)
        for _ in range(20):
            await FallingEdge(self.dut.clk_i)

    def design_stats(self):
        word = int(self.dut.stats_o.value)
        stats = []
        for client in range(CLIENTS):
            entry = field(word, STATS_W * client, STATS_W)
            stats.append([field(entry, 96, 32), field(entry, 64, 32), field(entry, 32, 32),
                          field(entry, 0, 32)])
        return stats

    def finish(self, log):
        """Compare events and counters with the model and raise on any mismatch."""
        if self.seen_events != self.expected_events:
            missing = self.expected_events - self.seen_events
            extra = self.seen_events - self.expected_events
            self.fail(f"events missing {dict(missing)} unexpected {dict(extra)}")
        design = self.design_stats()
        for client in range(CLIENTS):
            log.info("%s: design read txn %d beats %d write txn %d beats %d; "
                     "model %d %d %d %d", CLIENT_NAMES[client], *design[client],
                     *self.model_stats[client])
            if design[client] != self.model_stats[client]:
                self.fail(f"{CLIENT_NAMES[client]} counters {design[client]}, "
                          f"model {self.model_stats[client]}")
        log.info("checked %d read beats, %d write responses, %d events; "
                 "most reads outstanding %d; %d reads completed out of order",
                 self.checked_beats, self.checked_responses, sum(self.seen_events.values()),
                 self.slave.max_outstanding, self.slave.out_of_order)
        errors = self.errors + self.slave.errors
        assert not errors, "\n".join(errors)

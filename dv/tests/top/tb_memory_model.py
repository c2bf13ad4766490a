"""Memory model self-tests"""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from nsptb.axi_memory import DECERR, OKAY, SLVERR, AxiMemory
from nsptb.clocking import ClockReset, Watchdog, value_of

MASK512 = (1 << 512) - 1


class ScriptedMaster:
    """Issues AXI4 bursts on the loopback harness and records every response."""

    def __init__(self, dut, clock):
        self.dut = dut
        self.clock = clock
        self.read_requests = []
        self.write_requests = []
        self.read_beats = []
        self.write_responses = []
        self.read_issue = {}
        for name in ("awvalid", "wvalid", "arvalid", "awid", "awaddr", "awlen", "awsize",
                     "awburst", "wdata", "wstrb", "wlast", "arid", "araddr", "arlen", "arsize",
                     "arburst"):
            getattr(dut, f"m_axi_{name}_o").value = 0
        dut.m_axi_rready_o.value = 1
        dut.m_axi_bready_o.value = 1

    def start(self):
        cocotb.start_soon(self._issue_reads())
        cocotb.start_soon(self._issue_writes())
        cocotb.start_soon(self._collect())

    def read(self, identifier, address, beats, size=6):
        self.read_requests.append((identifier, address, beats, size))

    def write(self, identifier, address, data, size=6, strobe=(1 << 64) - 1, last_at=None):
        self.write_requests.append((identifier, address, data, size, strobe, last_at))

    async def _issue_reads(self):
        dut = self.dut
        while True:
            await FallingEdge(self.clock.clk)
            issued = sum(len(requests) for requests in self.read_issue.values())
            completed = sum(1 for beat in self.read_beats if beat[4])
            if not self.read_requests or issued - completed >= 64:
                dut.m_axi_arvalid_o.value = 0
                continue
            identifier, address, beats, size = self.read_requests[0]
            dut.m_axi_arvalid_o.value = 1
            dut.m_axi_arid_o.value = identifier
            dut.m_axi_araddr_o.value = address
            dut.m_axi_arlen_o.value = beats - 1
            dut.m_axi_arsize_o.value = size
            dut.m_axi_arburst_o.value = 1
            await ReadOnly()
            if value_of(dut.m_axi_arready_i):
                self.read_issue.setdefault(identifier, []).append((self.clock.cycle, address, beats))
                self.read_requests.pop(0)

    async def _issue_writes(self):
        dut = self.dut
        while True:
            await FallingEdge(self.clock.clk)
            if not self.write_requests:
                continue
            identifier, address, data, size, strobe, last_at = self.write_requests.pop(0)

            # Address first, then the data beats
            dut.m_axi_awvalid_o.value = 1
            dut.m_axi_awid_o.value = identifier
            dut.m_axi_awaddr_o.value = address
            dut.m_axi_awlen_o.value = len(data) - 1
            dut.m_axi_awsize_o.value = size
            dut.m_axi_awburst_o.value = 1
            while True:
                await ReadOnly()
                taken = value_of(dut.m_axi_awready_i)
                await FallingEdge(self.clock.clk)
                if taken:
                    break
            dut.m_axi_awvalid_o.value = 0
            for beat, word in enumerate(data):
                dut.m_axi_wvalid_o.value = 1
                dut.m_axi_wdata_o.value = word
                dut.m_axi_wstrb_o.value = strobe
                dut.m_axi_wlast_o.value = int(beat == (len(data) - 1 if last_at is None else last_at))
                while True:
                    await ReadOnly()
                    taken = value_of(dut.m_axi_wready_i)
                    await FallingEdge(self.clock.clk)
                    if taken:
                        break
            dut.m_axi_wvalid_o.value = 0
            self.write_requests_done = getattr(self, "write_requests_done", 0) + 1

    async def _collect(self):
        dut = self.dut
        while True:
            await FallingEdge(self.clock.clk)
            await ReadOnly()
            if value_of(dut.m_axi_rvalid_i) and value_of(dut.m_axi_rready_o):
                self.read_beats.append((self.clock.cycle, value_of(dut.m_axi_rid_i),
                                        value_of(dut.m_axi_rdata_i), value_of(dut.m_axi_rresp_i),
                                        value_of(dut.m_axi_rlast_i)))
            if value_of(dut.m_axi_bvalid_i) and value_of(dut.m_axi_bready_o):
                self.write_responses.append((self.clock.cycle, value_of(dut.m_axi_bid_i),
                                             value_of(dut.m_axi_bresp_i)))


async def setup(dut, **options):
    clock = ClockReset(dut)
    clock.start()
    watchdog = Watchdog(clock, idle_limit=5000, cycle_limit=200_000)
    watchdog.start()
    memory = AxiMemory(dut, clock, watchdog, **options)
    memory.start()
    master = ScriptedMaster(dut, clock)
    master.start()
    await clock.reset(4)
    return clock, memory, master


async def wait_until(clock, condition, limit, what):
    for _ in range(limit):
        await FallingEdge(clock.clk)
        if condition():
            return
    raise AssertionError(f"{what} did not happen within {limit} cycles")


@cocotb.test()
async def read_latency_is_exact(dut):
    """A lone read returns its first beat 300 cycles after its address handshake."""
    clock, memory, master = await setup(dut, jitter=0)
    memory.write_beat(0x1000, 0xABCD)
    memory.write_beat(0x1040, 0x1234)
    master.read(3, 0x1000, 2)
    await wait_until(clock, lambda: len(master.read_beats) == 2, 1000, "two read beats")
    issued = master.read_issue[3][0][0]
    first, second = master.read_beats
    dut._log.info("address at cycle %d, first beat at cycle %d", issued, first[0])
    assert first[0] - issued == 300, f"latency {first[0] - issued}, expected 300"
    assert (first[2], second[2]) == (0xABCD, 0x1234)
    assert (first[4], second[4]) == (0, 1), "rlast must mark only the last beat"
    assert first[1] == second[1] == 3
    assert memory.violations == []


@cocotb.test()
async def ids_return_out_of_order(dut):
    """Reads with different IDs complete out of order, reads with one ID in order."""
    clock, memory, master = await setup(dut, jitter=64, seed=5)
    for index in range(32):
        memory.write_beat(0x10000 + 64 * index, index)
    for index in range(32):
        master.read(index % 8, 0x10000 + 64 * index, 1)
    await wait_until(clock, lambda: len(master.read_beats) == 32, 3000, "32 read beats")
    returned = [beat[2] for beat in master.read_beats]
    dut._log.info("return order %s", returned)
    assert sorted(returned) == list(range(32)), "every read returns exactly once"
    assert returned != list(range(32)), "different IDs must be able to return out of order"
    for identifier in range(8):
        same = [value for value in returned if value % 8 == identifier]
        assert same == sorted(same), f"ID {identifier} returned out of order: {same}"
    for cycle, identifier, data, response, last in master.read_beats:
        assert data % 8 == identifier and response == OKAY and last == 1


@cocotb.test()
async def throttle_counts_reads_and_writes(dut):
    """At half of port peak, reads and writes together move half a beat per cycle."""
    clock, memory, master = await setup(dut, jitter=0, share=0.5, bucket=4)
    window = 4000
    for index in range(240):
        master.read(index % 64, 0x40000 + 1024 * (index % 64), 16)
    for index in range(120):
        master.write(1, 0x80000 + 1024 * index, [index] * 16)
    await wait_until(clock, lambda: len(master.read_beats) > 0, 1000, "first read beat")
    start = clock.cycle
    reads_before = len(master.read_beats)
    writes_before = sum(stats.write_beats for stats in memory.stats.values())
    await clock.cycles(window)
    reads = len(master.read_beats) - reads_before
    writes = sum(stats.write_beats for stats in memory.stats.values()) - writes_before
    rate = (reads + writes) / (clock.cycle - start)
    dut._log.info("%d read and %d write beats in %d cycles, %.3f per cycle", reads, writes,
                  clock.cycle - start, rate)
    assert reads > 0 and writes > 0, "both directions must move in the window"
    assert abs(rate - 0.5) < 0.02, f"throttled rate {rate:.3f}, expected 0.5"


@cocotb.test()
async def writes_store_and_respond(dut):
    """Written beats read back, and B returns each write's ID."""
    clock, memory, master = await setup(dut, jitter=16, ready_probability=0.6)
    words = [random.Random(2).getrandbits(512) for _ in range(4)]
    master.write(7, 0x2000, words)
    master.write(9, 0x3000, words[::-1])
    await wait_until(clock, lambda: len(master.write_responses) == 2, 1000, "two write responses")
    assert sorted(response[1] for response in master.write_responses) == [7, 9]
    assert all(response[2] == OKAY for response in master.write_responses)
    assert [memory.read_beat(0x2000 + 64 * i) for i in range(4)] == words
    master.read(1, 0x3000, 4)
    await wait_until(clock, lambda: len(master.read_beats) == 4, 1000, "read back")
    assert [beat[2] for beat in master.read_beats] == words[::-1]


@cocotb.test()
async def error_responses_and_bit_flips(dut):
    """SLVERR and DECERR by address range, and flipped bits on read data."""
    clock, memory, master = await setup(dut, jitter=0)
    memory.inject_response(0x4F80, 0x4FC0, SLVERR, writes=False)
    memory.inject_response(0x6000, 0x7000, DECERR)
    memory.write_beat(0x4000, 0)
    memory.flip_bits(0x4000, [3])
    memory.flip_bits(0x4040, [70, 71])
    master.read(1, 0x4F40, 3)
    master.read(2, 0x4000, 2)
    master.read(2, 0x4000, 2)
    master.write(4, 0x6000, [1, 2])
    await wait_until(clock, lambda: len(master.read_beats) == 7 and master.write_responses,
                     2000, "responses")
    by_id = {1: [], 2: []}
    for beat in master.read_beats:
        by_id[beat[1]].append(beat)
    assert [beat[3] for beat in by_id[1]] == [OKAY, SLVERR, OKAY]
    assert [beat[2] for beat in by_id[2]] == [1 << 3, 3 << 70, 0, 0], "each flip applies once"
    assert master.write_responses[0][2] == DECERR
    assert memory.read_beat(0x6000) == 0, "a write with DECERR stores nothing"


@cocotb.test()
async def statistics_by_client(dut):
    """Beats and bursts are counted per client address range."""
    clock, memory, master = await setup(dut, jitter=0)
    memory.add_client("far", 0x0, 0x100000)
    memory.add_client("ring", 0x100000, 0x200000)
    master.read(1, 0x1000, 4)
    master.read(2, 0x2000, 2)
    master.write(3, 0x100000, [5, 6, 7])
    await wait_until(clock, lambda: len(master.read_beats) == 6 and master.write_responses,
                     2000, "responses")
    far, ring = memory.stats["far"], memory.stats["ring"]
    assert (far.read_bursts, far.read_beats, far.write_beats) == (2, 6, 0)
    assert (ring.write_bursts, ring.write_beats, ring.read_beats) == (1, 3, 0)
    for line in memory.report():
        dut._log.info(line)


@cocotb.test()
async def protocol_checks_catch_faults(dut):
    """Size, 4 KB crossing, misalignment, strobes and wlast faults are each reported."""
    clock, memory, master = await setup(dut, jitter=0, raise_on_violation=False)
    master.read(1, 0x1000, 1, size=5)
    master.read(2, 0x1FC0, 2)
    master.read(3, 0x1010, 1)
    master.write(4, 0x2000, [1, 2], strobe=0xFF)
    master.write(5, 0x3000, [1, 2, 3], last_at=1)
    await clock.cycles(600)
    text = "\n".join(memory.violations)
    dut._log.info("violations:\n%s", text)
    for expected in ("size 5", "cross a 4 KB", "not aligned", "not all ones", "wlast 1 on beat 1"):
        assert expected in text, f"no violation reported for '{expected}'"

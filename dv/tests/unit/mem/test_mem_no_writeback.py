"""No write-back of corrected external words"""

import collections
import pathlib

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from mem_env import BOXCAR, FAR, PAGE_BEATS, STATUS_POISON, Env, Request, encode_beat

TEST_DIR = pathlib.Path(__file__).resolve().parent
REGION_BEATS = 0x10_0000 // 64
AREA_BEATS = 2 * PAGE_BEATS
HALF_PAGE = PAGE_BEATS // 2
QUIET_CYCLES = 3000

# Search clients with the beam and level that each one reads and writes
CLIENTS = ((FAR, 0, 0), (BOXCAR, 1, 2))


async def watch_write_addresses(dut, seen):
    """Record every write address that the port issues as (awid, address, beats)."""
    while True:
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        if int(dut.m_axi_awvalid_o.value) and int(dut.m_axi_awready_i.value):
            seen.append((int(dut.m_axi_awid_o.value), int(dut.m_axi_awaddr_o.value),
                         int(dut.m_axi_awlen_o.value) + 1))


class Area:
    """Beats of one client's area with stuck bit errors, and the rewrites issued to them."""

    def __init__(self, env, client, beam, level):
        self.env = env
        self.client = client
        self.beam = beam
        self.level = level
        self.first = beam * REGION_BEATS
        self.grain = 1000 * (client + 1)
        self.written = []
        self.last_data = {}
        self.read_order = collections.deque()
        self.rewrite_on_return = set()
        self.races = {}
        self.race_outcomes = collections.Counter()

    def bus_beat(self, offset):
        return self.env.data_base // 64 + self.first + offset

    def preload(self):
        """Fill the area and give a quarter of its beats one and an eighth two stuck bits."""
        rng = self.env.rng
        single = []
        double = []
        for offset in range(AREA_BEATS):
            beat = self.bus_beat(offset)
            self.env.preload(beat, rng.getrandbits(448))
            granule = rng.randrange(7)
            bit = 64 * granule + rng.randrange(64)
            if offset % 8 in (1, 4):
                self.env.slave.flips[beat] = 1 << bit
                single.append(offset)
            elif offset % 8 == 6:
                other = 64 * granule + (bit % 64 + 1 + rng.randrange(63)) % 64
                self.env.slave.flips[beat] = 1 << bit | 1 << other
                double.append(offset)
        return single, double

    def next_grain(self):
        self.grain += 1
        return self.grain

    def read(self, offset, beats, unordered=False):
        self.env.add(Request(self.client, False, self.first + offset, beats, beam=self.beam,
                             level=self.level, grain=self.next_grain(), unordered=unordered))
        self.read_order.extend((beat, unordered) for beat in range(offset, offset + beats))

    def write(self, offset, beats):
        data = [self.env.rng.getrandbits(448) for _ in range(beats)]
        for index, word in enumerate(data):
            old = self.env.logical[self.bus_beat(offset + index)]
            self.races[offset + index] = (old, word)
        request = Request(self.client, True, self.first + offset, beats, beam=self.beam,
                          level=self.level, grain=self.next_grain(), data=data)
        self.env.add(request)
        self.written.append(request)
        for index, word in enumerate(data):
            self.last_data[offset + index] = word

    def returned(self, word):
        """Queue the rewrite of a beat as soon as its read data reach the client, and sort the
        data of a read that raced a write into old and new."""
        offset, unordered = self.read_order.popleft()
        if unordered and (word >> 1) & 3 != STATUS_POISON:
            old, new = self.races[offset]
            data = word >> 3
            outcome = "new" if data == new else "old" if data == old else "neither"
            self.race_outcomes[outcome] += 1
        if offset in self.rewrite_on_return:
            self.rewrite_on_return.discard(offset)
            self.write(offset, 1)


def rewrite_on_return(env, areas):
    """Let each area rewrite beats as their read data arrive at the client."""
    check_read = env.check_read

    def check_and_rewrite(client, word):
        check_read(client, word)
        areas[client].returned(word)

    env.check_read = check_and_rewrite


@cocotb.test()
async def no_writeback(dut):
    """Corrected and poisoned reads issue no write, and every client rewrite lands as written.

    Beats carry stuck single-bit and double-bit errors, so every read of them is corrected or
    poisoned. The clients first only read. They then rewrite beats as soon as the corrected
    data arrive, 100 cycles after the read, while the read is still in flight, and ahead of
    a read of the same beats. Every write address on the port must be one of the clients'
    own writes, in their order, and every rewritten beat must hold the client's last data
    with its check bytes.
    """
    env = Env(dut, seed=22, latency=300)
    seen = []
    areas = {client: Area(env, client, beam, level) for client, beam, level in CLIENTS}
    rewrite_on_return(env, areas)
    await env.start()
    cocotb.start_soon(watch_write_addresses(dut, seen))
    stuck = {client: area.preload() for client, area in areas.items()}
    preloaded = dict(env.slave.memory)
    for client, (single, double) in stuck.items():
        dut._log.info("client %d: %d beats with one stuck bit, %d with two", client,
                      len(single), len(double))

    # Read every beat of both areas in bursts, with no write queued
    for area in areas.values():
        offset = 0
        while offset < AREA_BEATS:
            beats = min(1 + offset % 4, PAGE_BEATS - offset % PAGE_BEATS)
            area.read(offset, beats)
            offset += beats
    await env.drain()
    for _ in range(QUIET_CYCLES):
        await FallingEdge(dut.clk_i)
    dut._log.info("read-only phase: %d read beats checked, %d write addresses on the port",
                  env.checked_beats, len(seen))
    assert not seen, f"write addresses after read-only traffic: {seen[:4]}"

    # Rewrite the corrupted beats of the first half page as soon as their corrected data arrive
    for area in areas.values():
        single, double = stuck[area.client]
        for offset in sorted(single + double):
            if offset < HALF_PAGE:
                area.rewrite_on_return.add(offset)
                area.read(offset, 1)
    await env.drain()

    # Rewrite the second half page 100 cycles after its reads end
    for area in areas.values():
        for offset in range(HALF_PAGE, PAGE_BEATS, 8):
            area.read(offset, 8)
    await env.drain()
    for _ in range(100):
        await FallingEdge(dut.clk_i)
    for area in areas.values():
        for offset in range(HALF_PAGE, PAGE_BEATS, 8):
            area.write(offset, 8)
    await env.drain()

    # Race rewrites of the second page against reads of the same beats, in both orders
    for area in areas.values():
        for offset in range(PAGE_BEATS, AREA_BEATS, 4):
            if offset % 8 == 0:
                area.read(offset, 4, unordered=True)
                area.write(offset, 4)
            else:
                area.write(offset, 4)
                area.read(offset, 4, unordered=True)
    await env.drain()
    for area in areas.values():
        dut._log.info("client %d: racing reads returned %s", area.client,
                      dict(area.race_outcomes))
        assert not area.race_outcomes["neither"], \
            f"client {area.client}: a racing read returned neither the old nor the new data"
    written = sum(len(area.written) for area in areas.values())
    dut._log.info("rewrite phases: %d client writes, %d write addresses on the port",
                  written, len(seen))

    # Read everything back once every write has its response
    for area in areas.values():
        for offset in range(0, AREA_BEATS, 8):
            area.read(offset, 8)
    await env.drain()
    for _ in range(QUIET_CYCLES):
        await FallingEdge(dut.clk_i)

    # Check the port's write addresses against the clients' writes, in each client's order
    for client, area in areas.items():
        expected = [(env.data_base + (request.beat_addr * 64), request.beats)
                    for request in area.written]
        issued = [(address, beats) for awid, address, beats in seen if awid == client]
        dut._log.info("client %d: %d writes issued, %d on the port", client, len(expected),
                      len(issued))
        assert issued == expected, \
            f"client {client} write addresses differ from its own writes " \
            f"({len(issued)} on the port, {len(expected)} issued)"
    others = [entry for entry in seen if entry[0] not in areas]
    assert not others, f"write addresses of no search client: {others[:4]}"

    # Check that every rewritten beat holds its last data and the others are untouched
    for area in areas.values():
        for offset in range(AREA_BEATS):
            beat = area.bus_beat(offset)
            if offset in area.last_data:
                expected = encode_beat(area.last_data[offset])
            else:
                expected = preloaded[beat]
            assert env.slave.memory.get(beat) == expected, \
                f"client {area.client} beat {offset} does not hold its last client data"
        dut._log.info("client %d: %d of %d beats rewritten, all as written", area.client,
                      len(area.last_data), AREA_BEATS)
    env.finish(dut._log)


def test_mem_no_writeback():
    import nsp_sim

    sources = []
    for listing in ("common.f", "common_sim.f", "mem.f"):
        for line in (nsp_sim.ROOT / "rtl" / listing).read_text().splitlines():
            if line.strip():
                sources.append(nsp_sim.ROOT / line.strip())
    nsp_sim.run(name="mem_unit", toplevel="nsp_mem", sources=sources,
                test_module="test_mem_no_writeback", test_dir=TEST_DIR, reduced=True)

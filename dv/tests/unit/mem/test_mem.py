"""Memory port unit tests against the bench's AXI4 slave and client model."""

import pathlib

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from mem_env import (BOXCAR, CAND, DECERR, FAR, MAX_BURST, PAGE_BEATS, RING_INTERVAL, SLVERR,
                     Env, Request, encode_beat)

TEST_DIR = pathlib.Path(__file__).resolve().parent
REGION_BEATS = 0x10_0000 // 64
SHARE_SEARCH_REQUESTS = 16000


def random_burst(rng, low, span, max_beats=MAX_BURST):
    """Pick a burst inside [low, low + span) that stays within one 4 KB page."""
    beats = rng.randint(1, max_beats)
    page = rng.randrange(low // PAGE_BEATS, (low + span) // PAGE_BEATS)
    offset = rng.randrange(0, PAGE_BEATS - beats + 1)
    return page * PAGE_BEATS + offset, beats


def search_read(env, client, beam, beat_addr, beats, grain=0, level=0, stale=False):
    return Request(client, False, beat_addr, beats, beam=beam, level=level, grain=grain,
                   stale=stale)


def preload_region(env, beam, count):
    """Fill the first beats of a beam's region with random encoded data."""
    first = env.data_base // 64 + beam * REGION_BEATS
    for beat in range(first, first + count):
        env.preload(beat, env.rng.getrandbits(448))


def preload_raw(env, first, count):
    for beat in range(first, first + count):
        env.preload(beat, env.rng.getrandbits(512), raw=True)


@cocotb.test()
async def out_of_order_reads(dut):
    """Reads from every client with 300-cycle latency and IDs returned out of order."""
    env = Env(dut, seed=11)
    await env.start()
    preload_region(env, 0, 2048)
    preload_region(env, 1, 2048)
    raw_first = 0x4000
    preload_raw(env, raw_first, 512)
    for index in range(400):
        for client, beam in ((FAR, 0), (BOXCAR, 1)):
            beat_addr, beats = random_burst(env.rng, beam * REGION_BEATS, 2048, max_beats=3)
            env.add(search_read(env, client, beam, beat_addr, beats, grain=index,
                                level=index % 3))
        if index % 8 == 0:
            beat_addr, beats = random_burst(env.rng, raw_first, 512)
            env.add(Request(CAND, False, beat_addr, beats))
    dut._log.info("issued 800 search reads and 50 raw reads")
    await env.drain()
    dut._log.info("most reads outstanding: %d of 64", env.slave.max_outstanding)
    if env.slave.max_outstanding != 64:
        env.fail(f"outstanding reads peaked at {env.slave.max_outstanding}, expected 64")
    if env.slave.out_of_order < 100:
        env.fail(f"only {env.slave.out_of_order} reads completed out of order")
    env.finish(dut._log)


@cocotb.test()
async def writes_then_read_back(dut):
    """Writes from every client, response routing, encoded contents, then reads of them."""
    env = Env(dut, seed=12, latency=120)
    await env.start()
    rng = env.rng
    written = []
    for index in range(150):
        for client, beam in ((FAR, 2), (BOXCAR, 3)):
            beat_addr, beats = random_burst(rng, beam * REGION_BEATS + 64 * (index % 16), 64)
            data = [rng.getrandbits(448) for _ in range(beats)]
            request = Request(client, True, beat_addr, beats, beam=beam, grain=index, data=data)
            env.add(request)
            written.append(request)
        if index % 3 == 0:
            beat_addr, beats = random_burst(rng, 0x8000 + 64 * (index % 8), 64)
            data = [rng.getrandbits(512) for _ in range(beats)]
            request = Request(CAND, True, beat_addr, beats, data=data)
            env.add(request)
            written.append(request)
    dut._log.info("issued %d writes", len(written))
    await env.drain()

    # Check the stored beats against the model's encoder
    mismatches = 0
    for beat, data in env.logical.items():
        raw = beat < env.data_base // 64
        expected = data if raw else encode_beat(data)
        if env.slave.memory.get(beat) != expected:
            mismatches += 1
    dut._log.info("checked %d stored beats, %d mismatches", len(env.logical), mismatches)
    if mismatches:
        env.fail(f"{mismatches} stored beats differ from the model")

    # Read back the last contents of every written burst
    for request in written:
        env.add(Request(request.client, False, request.beat_addr, request.beats,
                        beam=request.beam, grain=request.grain))
    await env.drain()
    env.finish(dut._log)


@cocotb.test()
async def throttled_bandwidth(dut):
    """Reads against a slave throttled to half the port's peak rate."""
    env = Env(dut, seed=13, share=0.5, read_ready=1.0)
    env.slave.ready_rate = 1.0
    await env.start()
    preload_region(env, 0, 4096)
    preload_region(env, 1, 4096)
    for index in range(600):
        for client, beam in ((FAR, 0), (BOXCAR, 1)):
            page = env.rng.randrange(0, 64)
            beat_addr = beam * REGION_BEATS + page * PAGE_BEATS + 4 * env.rng.randrange(0, 16)
            env.add(search_read(env, client, beam, beat_addr, 4, grain=index))
    await env.drain()
    cycles = env.slave.r_cycles
    window = cycles[len(cycles) // 4: 3 * len(cycles) // 4]
    rate = (len(window) - 1) / (window[-1] - window[0])
    dut._log.info("read beats per cycle in steady state: %.3f (slave share 0.5)", rate)
    if not 0.45 <= rate <= 0.51:
        env.fail(f"throttled read rate {rate:.3f} outside 0.45 to 0.51")
    env.finish(dut._log)


@cocotb.test()
async def ecc_errors(dut):
    """Single and double bit errors in every granule position, the spare byte and stale reads."""
    env = Env(dut, seed=14, latency=60)
    await env.start()
    rng = env.rng
    base = env.data_base // 64
    beat = base
    cases = []
    for granule in range(7):
        data_bit = 64 * granule + rng.randrange(64)
        check_bit = 448 + 8 * granule + rng.randrange(8)
        other_data = 64 * granule + (data_bit % 64 + 1 + rng.randrange(63)) % 64
        for flips in ([data_bit], [check_bit], [data_bit, other_data], [data_bit, check_bit]):
            cases.append((beat, flips))
            beat += 1
    cases.append((beat, [504 + rng.randrange(8)]))
    beat += 1
    cases.append((beat, [3, 64 * 5 + 9, 64 * 5 + 10]))
    beat += 1
    for first, flips in cases:
        env.preload(first, rng.getrandbits(448))
        env.slave.flips[first] = sum(1 << bit for bit in flips)
    dut._log.info("prepared %d beats with bit flips", len(cases))
    for index, (first, _) in enumerate(cases):
        client = FAR if index % 2 == 0 else BOXCAR
        env.add(search_read(env, client, 0, first - base, 1, grain=100 + index, level=index % 3))

    # Read the same beats as bursts and as stale history
    for page_first in range(0, len(cases), 8):
        beats = min(8, len(cases) - page_first)
        if (page_first % PAGE_BEATS) + beats <= PAGE_BEATS:
            env.add(search_read(env, BOXCAR, 0, page_first, beats, grain=200 + page_first))
    env.add(search_read(env, FAR, 0, 2, 2, grain=300, stale=True))
    await env.drain()

    # Check that no corrected word was written back to external memory
    assert env.slave.write_address_count == 0, \
        f"{env.slave.write_address_count} writes after read-only traffic with correctable words"
    dut._log.info("no write-back followed %d corrected and uncorrectable reads", len(cases))
    env.finish(dut._log)


@cocotb.test()
async def axi_error_responses(dut):
    """SLVERR and DECERR on reads and writes of every client."""
    env = Env(dut, seed=15, latency=80)
    await env.start()
    rng = env.rng
    base = env.data_base // 64
    preload_region(env, 0, 256)
    preload_raw(env, 0x2000, 256)
    for offset in range(0, 256, 5):
        env.slave.read_errors[base + offset] = SLVERR if offset % 2 else DECERR
        env.slave.read_errors[0x2000 + offset] = SLVERR
    for offset in range(0, 256, 7):
        env.slave.write_errors[base + REGION_BEATS + offset] = DECERR if offset % 2 else SLVERR
        env.slave.write_errors[0x3000 + offset] = SLVERR
    for index in range(60):
        beat_addr, beats = random_burst(rng, 0, 256, max_beats=8)
        env.add(search_read(env, FAR if index % 2 else BOXCAR, 0, beat_addr, beats, grain=index))
        beat_addr, beats = random_burst(rng, REGION_BEATS, 256, max_beats=8)
        env.add(Request(BOXCAR if index % 2 else FAR, True, beat_addr, beats, beam=1, grain=index,
                        data=[rng.getrandbits(448) for _ in range(beats)]))
        beat_addr, beats = random_burst(rng, 0x2000, 256, max_beats=8)
        env.add(Request(CAND, False, beat_addr, beats))
        beat_addr, beats = random_burst(rng, 0x3000, 256, max_beats=8)
        env.add(Request(CAND, True, beat_addr, beats,
                        data=[rng.getrandbits(512) for _ in range(beats)]))
    await env.drain()
    env.finish(dut._log)


@cocotb.test()
async def region_violations(dut):
    """Requests outside their beam's region are not issued and are reported."""
    env = Env(dut, seed=16, latency=50)
    await env.start()
    rng = env.rng
    preload_region(env, 1, 512)
    stored_before = dict(env.slave.memory)
    outside = [(2 * REGION_BEATS + 64, 4), (4 * REGION_BEATS + 8, 2), (REGION_BEATS - 4, 4)]
    for index in range(80):
        for client in (FAR, BOXCAR):
            if index % 3 == 0:
                beat_addr, beats = outside[index % len(outside)]
            else:
                beat_addr, beats = random_burst(rng, REGION_BEATS, 512, max_beats=6)
            if index % 2:
                env.add(search_read(env, client, 1, beat_addr, beats, grain=index, level=1))
            else:
                write_at = beat_addr if index % 3 == 0 else beat_addr + 512
                env.add(Request(client, True, write_at, beats, beam=1, grain=index, level=2,
                                data=[rng.getrandbits(448) for _ in range(beats)]))
    await env.drain()
    for beat, data in env.slave.memory.items():
        offset = beat - env.data_base // 64
        if not REGION_BEATS <= offset < 2 * REGION_BEATS and stored_before.get(beat) != data:
            env.fail(f"dropped write reached beat {beat:#x}")
    env.finish(dut._log)


@cocotb.test()
async def region_of_request_epoch(dut):
    """Each request's region comes from its own epoch's data base and beam stride."""
    env = Env(dut, seed=20, latency=50)
    narrow_stride = 0x1000
    moved_base = 0x2000_0000
    env.set_region(1, env.data_base, narrow_stride)
    env.set_region(2, moved_base, env.beam_stride)
    await env.start()
    rng = env.rng
    preload_region(env, 1, 512)
    narrow_beats = narrow_stride // 64
    moved_first = moved_base // 64 + REGION_BEATS
    for beat in range(moved_first, moved_first + 256):
        env.preload(beat, rng.getrandbits(448))
    for index in range(60):
        client = FAR if index % 2 else BOXCAR

        # Read beam 1 under the old epoch, inside its wide region and past the narrow one
        beat_addr, beats = random_burst(rng, REGION_BEATS, 512, max_beats=6)
        env.add(search_read(env, client, 1, beat_addr, beats, grain=index, level=0))

        # Read beam 1 under the narrow stride, half inside and half outside its region
        if index % 2:
            beat_addr, beats = random_burst(rng, narrow_beats, narrow_beats, max_beats=6)
        else:
            beat_addr, beats = random_burst(rng, REGION_BEATS, 512, max_beats=6)
        env.add(Request(client, False, beat_addr, beats, beam=1, level=1, grain=index, epoch=1))

        # Read beam 1 under the moved data base
        beat_addr, beats = random_burst(rng, REGION_BEATS, 256, max_beats=6)
        env.add(Request(client, False, beat_addr, beats, beam=1, level=2, grain=index, epoch=2))
    expected = sum(env.expected_events.values())
    dut._log.info("queued 180 reads over three epochs, %d region violations expected", expected)
    if expected != 30:
        env.fail(f"the model expects {expected} region violations, the test plans 30")
    await env.drain()
    env.finish(dut._log)


def random_traffic(env, count, grain_base=0):
    """Queue mixed reads and writes on disjoint areas of beams 0 and 1 and the raw area."""
    rng = env.rng
    for index in range(count):
        client = rng.choice((FAR, BOXCAR, BOXCAR, FAR, CAND))
        write = rng.random() < 0.4
        if client == CAND:
            low = 0x6000 if write else 0x2000
            beat_addr, beats = random_burst(rng, low, 256, max_beats=8)
            data = [rng.getrandbits(512) for _ in range(beats)] if write else None
            env.add(Request(CAND, write, beat_addr, beats, data=data))
            continue
        beam = rng.randrange(2)
        low = beam * REGION_BEATS + (1024 if write else 0)
        beat_addr, beats = random_burst(rng, low, 512, max_beats=8)
        data = [rng.getrandbits(448) for _ in range(beats)] if write else None
        env.add(Request(client, write, beat_addr, beats, beam=beam, grain=grain_base + index,
                        data=data))


@cocotb.test()
async def reset_in_flight(dut):
    """Reset with reads and writes outstanding, then traffic from the first cycle after reset."""
    env = Env(dut, seed=17, latency=300)
    await env.start()
    for round_index, delay in enumerate((150, 420, 900)):
        preload_region(env, 0, 512)
        preload_region(env, 1, 512)
        preload_raw(env, 0x2000, 256)
        random_traffic(env, 200, grain_base=1000 * round_index)
        for _ in range(delay):
            await FallingEdge(dut.clk_i)
        dut._log.info("round %d: reset after %d cycles with %d reads outstanding", round_index,
                      delay, env.slave.outstanding())

        def restart(round_index=round_index):
            env.slave.memory = {}
            preload_region(env, 0, 512)
            preload_region(env, 1, 512)
            preload_raw(env, 0x2000, 256)
            random_traffic(env, 150, grain_base=1000 * round_index + 500)

        await env.reset(on_release=restart)
        dut._log.info("round %d: reset released with %d requests queued", round_index,
                      sum(len(queue) for queue in env.pending))
        await env.drain()
        env.finish(dut._log)


@cocotb.test()
async def init_busy_holds_issue(dut):
    """Nothing is issued while init_busy_i is high; a request waits and goes right after."""
    env = Env(dut, seed=18, latency=40)
    env.init_busy = 1
    await env.start()
    preload_region(env, 0, 64)
    env.add(search_read(env, FAR, 0, 0, 4, grain=1))
    env.add(Request(BOXCAR, True, 128, 2, beam=0, grain=2,
                    data=[env.rng.getrandbits(448) for _ in range(2)]))
    for _ in range(300):
        await FallingEdge(dut.clk_i)
    if env.slave.write_addresses or env.slave.max_outstanding:
        env.fail("address issued during init")
    dut._log.info("held for 300 cycles under init_busy_i; releasing")
    env.init_busy = 0
    await env.drain(limit=2000)
    env.finish(dut._log)


@cocotb.test()
async def mixed_random_traffic(dut):
    """Mixed random traffic from all clients with back-pressure on every channel."""
    env = Env(dut, seed=19, latency=300, read_ready=0.5)
    await env.start()
    preload_region(env, 0, 512)
    preload_region(env, 1, 512)
    preload_raw(env, 0x2000, 256)
    random_traffic(env, 1200)
    await env.drain()
    env.finish(dut._log)


async def watch_ring_writes(dut, cycles):
    """Record the cycle of every ring write burst on AW with its beats."""
    cycle = 0
    while True:
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        cycle += 1
        if (int(dut.m_axi_awvalid_o.value) and int(dut.m_axi_awready_i.value)
                and int(dut.m_axi_awid_o.value) == CAND):
            cycles.append((cycle, int(dut.m_axi_awlen_o.value) + 1))


@cocotb.test()
async def ring_share_under_burst(dut):
    """A candidate burst keeps ring writes waiting while one-beat search reads and writes
    flood the port. The ring takes one beat every RING_INTERVAL cycles and no more."""
    env = Env(dut, seed=21, latency=100)
    env.request_rate = 1.0
    await env.start()
    preload_region(env, 0, 256)
    preload_region(env, 1, 256)
    ring_cycles = []
    cocotb.start_soon(watch_ring_writes(dut, ring_cycles))

    # Queue the burst of descriptors and enough short search traffic to outlast it
    descriptors = 48
    for index in range(descriptors):
        env.add(Request(CAND, True, 0x6000 + index % 256, 1,
                        data=[env.rng.getrandbits(512)]))
    for index in range(SHARE_SEARCH_REQUESTS):
        client, beam = ((FAR, 0), (BOXCAR, 1))[index % 2]
        write = index % 5 == 4
        beat_addr = beam * REGION_BEATS + (256 if write else 0) + env.rng.randrange(0, 256)
        data = [env.rng.getrandbits(448)] if write else None
        env.add(Request(client, write, beat_addr, 1, beam=beam, grain=index, data=data))
    dut._log.info("queued %d descriptors and %d one-beat search requests", descriptors,
                  SHARE_SEARCH_REQUESTS)
    await env.drain(limit=200000)

    # Check the ring's beats in every window of 10 intervals, allowing for the address queue
    window = 10 * RING_INTERVAL
    slack = 3
    starts = [cycle for cycle, _ in ring_cycles]
    most = 0
    first = 0
    for last, (cycle, _) in enumerate(ring_cycles):
        while starts[first] <= cycle - window:
            first += 1
        most = max(most, sum(beats for _, beats in ring_cycles[first:last + 1]))
    span = ring_cycles[-1][0] - ring_cycles[0][0]
    rate = (len(ring_cycles) - 1) / span
    dut._log.info("ring writes: %d, at most %d beats in %d cycles, one per %.1f cycles",
                  len(ring_cycles), most, window, 1 / rate)
    if len(ring_cycles) != descriptors:
        env.fail(f"{len(ring_cycles)} ring writes on AW, expected {descriptors}")
    if most > window // RING_INTERVAL + slack:
        env.fail(f"{most} ring beats in {window} cycles, share allows {window // RING_INTERVAL}")
    if rate < 0.9 / RING_INTERVAL:
        env.fail(f"ring took one beat per {1 / rate:.1f} cycles while waiting, "
                 f"share gives one per {RING_INTERVAL}")
    env.finish(dut._log)


def test_mem():
    import nsp_sim

    sources = []
    for listing in ("common.f", "common_sim.f", "mem.f"):
        for line in (nsp_sim.ROOT / "rtl" / listing).read_text().splitlines():
            if line.strip():
                sources.append(nsp_sim.ROOT / line.strip())
    nsp_sim.run(name="mem_unit", toplevel="nsp_mem", sources=sources, test_module="test_mem",
                test_dir=TEST_DIR, reduced=True)

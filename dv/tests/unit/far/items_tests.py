"""nsp_fdmt_far_items cocotb tests against the model of the item buffer"""

import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from items_model import expected_stream, item_beats, make_item, stalled_intake
from nsptb.clocking import ClockReset, Watchdog
from nsptb.svpackage import nsp_pkg

PKG = nsp_pkg()
MAX_DELAY = PKG.constants["MaxDelay"]
OUT_DEPTH = 4
INIT_LIMIT = 4000
MACRO_DEPTH = {"gen_2048x39": 2048, "gen_256x256": 256, "gen_64x256": 64, "gen_256x32": 256,
               "gen_128x64": 128}


class Bench:
    """Source, sink and event port of the buffer, each driven at the falling edge."""

    def __init__(self, dut, seed, valid_rate=1.0, ready_rate=1.0, error_ready=1.0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.valid_rate = valid_rate
        self.ready_rate = ready_rate
        self.error_ready = error_ready
        self.clock = ClockReset(dut)
        self.watchdog = Watchdog(self.clock, idle_limit=5000)
        self.received = []
        self.received_cycles = []
        self.events = []
        self.taken = 0
        self.blocked = 0
        self.first_taken = None
        self.last_out = None

    async def start(self):
        dut = self.dut
        dut.in_valid_i.value = 0
        dut.in_data_i.value = 0
        dut.out_ready_i.value = 0
        dut.error_ready_i.value = 0
        dut.init_i.value = 0
        self.clock.start()
        await self.clock.cycles(4)
        await self.clock.release_reset()
        cocotb.start_soon(self._sink())
        self.watchdog.start()
        await self.initialize()

    async def initialize(self):
        """Pulse init_i and wait for the walk, during which no beat may be taken, and for the
        input to become ready with init_done_o."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.init_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.init_i.value = 0
        for cycle in range(INIT_LIMIT):
            await ReadOnly()
            if int(dut.init_done_o.value):
                assert int(dut.in_ready_o.value), "input not ready when initialization finished"
                dut._log.info("RAMs initialized in %d cycles, input ready", cycle)
                self.watchdog.progress("init")
                return
            assert not int(dut.in_ready_o.value), "beat taken during initialization"
            await FallingEdge(dut.clk_i)
        raise AssertionError(f"initialization not done in {INIT_LIMIT} cycles")

    async def _sink(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            if self.clock.in_reset:
                dut.out_ready_i.value = 0
                dut.error_ready_i.value = 0
                continue
            dut.out_ready_i.value = int(self.rng.random() < self.ready_rate)
            dut.error_ready_i.value = int(self.rng.random() < self.error_ready)
            await ReadOnly()
            if int(dut.out_valid_o.value) and int(dut.out_ready_i.value):
                self.received.append(int(dut.out_data_o.value))
                self.received_cycles.append(self.clock.cycle)
                self.last_out = self.clock.cycle
                self.watchdog.progress("beat out")
            if int(dut.error_valid_o.value) and int(dut.error_ready_i.value):
                event = PKG.decode("error_event_t", int(dut.error_o.value))
                event["span"] = int(dut.error_span_o.value)
                self.events.append(event)

    async def drive(self, beats, count=None):
        """Offer `beats` in order, or only the first `count`, and count the blocked cycles."""
        dut = self.dut
        for beat in beats[:count]:
            await FallingEdge(dut.clk_i)
            while self.rng.random() >= self.valid_rate:
                dut.in_valid_i.value = 0
                await FallingEdge(dut.clk_i)
            dut.in_valid_i.value = 1
            dut.in_data_i.value = PKG.encode("row_beat_t", beat)
            while True:
                await ReadOnly()
                if int(dut.in_ready_o.value):
                    break
                self.blocked += 1
                await FallingEdge(dut.clk_i)
            self.taken += 1
            if self.first_taken is None:
                self.first_taken = self.clock.cycle
            self.watchdog.progress("beat in")
        await FallingEdge(dut.clk_i)
        dut.in_valid_i.value = 0

    async def wait_received(self, total, what):
        await self.watchdog.wait_for(lambda: len(self.received) >= total, what)

    def check(self, beats, events=(), received=None):
        received = self.received if received is None else received
        assert len(received) == len(beats), f"{len(received)} beats out, {len(beats)} expected"
        for number, (got, beat) in enumerate(zip(received, beats)):
            want = PKG.encode("row_beat_t", beat)
            assert got == want, (f"beat {number}: {PKG.decode('row_beat_t', got)} "
                                 f"against {PKG.decode('row_beat_t', want)}")
        assert self.events == list(events), f"events {self.events} against {list(events)}"


def level_items(rng, delays, grains, flush_every=0):
    """Items of beams 0 and 1 at every level in work order, with flush items between."""
    items = []
    for grain in range(grains):
        for delay in delays:
            for beam in range(2):
                for level in range(3):
                    items.append(make_item(rng, beam, grain, level, delay))
                    if flush_every and len(items) % flush_every == 0:
                        items.append(make_item(rng, beam, grain, level, delay, flush=True))
    return items


def all_beats(items):
    return [beat for item in items for beat in item_beats(item)]


def stored_word(dut, half, part, address):
    """Handle of the RAM model word of one address of one part, data bits lowest."""
    ram = dut.gen_half[half].gen_part[part].u_ram.u_ram
    if hasattr(ram, "gen_flops"):
        return ram.gen_flops.mem_q[address]
    for name, depth in MACRO_DEPTH.items():
        if hasattr(ram.gen_macro.gen_row[0].gen_column[0], name):
            column = ram.gen_macro.gen_row[address // depth].gen_column[0]
            return getattr(column, name).u_macro.mem[address % depth]
    raise AssertionError("no RAM model found under the ECC RAM")


READ_RATE = 0.8


@cocotb.test()
async def back_to_back_levels(dut):
    """Items of every level at D = 64 and at the largest D, with flush items, back to back.

    The first pass offers a beat every cycle to a sink that is always ready. The reader must
    move four beats in five cycles within an item, and the halves cost the source only what the
    reader's rate and the items' sizes explain. The second pass throttles both sides at random.
    """
    rng = random.Random(1)
    bench = Bench(dut, 1)
    await bench.start()
    items = level_items(rng, (64, MAX_DELAY), 1, flush_every=4)
    beats = all_beats(items)
    dut._log.info("pass 1: %d items, %d beats, source and sink always ready", len(items),
                  len(beats))
    await bench.drive(beats)
    await bench.wait_received(len(beats), "first pass")
    cycles = bench.last_out - bench.first_taken + 1
    dut._log.info("pass 1: %d beats in %d cycles (%.3f beats a cycle), source blocked in %d "
                  "cycles", len(beats), cycles, len(beats) / cycles, bench.blocked)

    # Time the reader over the largest item, from its header to its last row
    start = 0
    for item in items:
        size = len(item_beats(item))
        if size == MAX_DELAY + 1:
            span = bench.received_cycles[start + size - 1] - bench.received_cycles[start] + 1
            dut._log.info("pass 1: %d beats of a level-0 item in %d cycles (%.3f a cycle)",
                          size, span, size / span)
            assert size / span >= READ_RATE - 1.0 / size, "reader slower than 4 beats in 5"
        start += size

    # Bound the whole pass by the first item's writes and then, item by item, the slower of
    # reading one item and writing the next
    bound = len(item_beats(items[0])) + sum(
        max(len(item_beats(first)), len(item_beats(second))) / READ_RATE
        for first, second in zip(items, items[1:] + [items[-1]]))
    assert cycles <= bound + 50, f"pass 1 took {cycles} cycles, bound {bound:.0f}"

    more = level_items(rng, (64, 256), 3, flush_every=5)
    bench.valid_rate = 0.8
    bench.ready_rate = 0.4
    extra = all_beats(more)
    dut._log.info("pass 2: %d items, %d beats, source at 0.8 and sink at 0.4", len(more),
                  len(extra))
    await bench.drive(extra)
    await bench.wait_received(len(beats) + len(extra), "second pass")
    expected, events = expected_stream(items + more)
    bench.check(expected, events)
    dut._log.info("%d beats of %d items match the model", len(expected), len(items + more))


@cocotb.test()
async def full_and_empty(dut):
    """No beat leaves before its item is complete, and both halves fill while the sink waits."""
    rng = random.Random(2)
    bench = Bench(dut, 2, ready_rate=0.0)
    await bench.start()
    first = make_item(rng, 0, 0, 0, 64)
    beats = item_beats(first)

    # Hold back the first item's last beat
    await bench.drive(beats, len(beats) - 1)
    for _ in range(100):
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        assert not int(dut.out_valid_o.value), "beat out before its item was complete"
    dut._log.info("empty: no beat out in 100 cycles while the first item lacked its last row")
    await bench.drive(beats[-1:])

    # Fill both halves behind a sink that takes nothing
    items = [first] + [make_item(rng, beam, 0, level, 64) for beam in (0, 1) for level in (1, 2)]
    later = all_beats(items[1:])
    intake = stalled_intake(items, OUT_DEPTH)
    feeder = cocotb.start_soon(bench.drive(later))
    await bench.clock.cycles(300)
    await ReadOnly()
    assert not int(dut.in_ready_o.value), "input ready with both halves full"
    assert bench.taken == intake, f"{bench.taken} beats taken, model {intake}"
    assert int(dut.full_q.value) == 0b11, "halves not both full"
    dut._log.info("full: %d beats taken with the sink stopped, as the model says", bench.taken)

    # Let the sink drain everything
    bench.ready_rate = 1.0
    await feeder
    expected, events = expected_stream(items)
    await bench.wait_received(len(expected), "drain")
    bench.check(expected, events)
    dut._log.info("drained %d beats in order", len(expected))


@cocotb.test()
async def poisoned_words(dut):
    """Double-bit errors in every part of a word give a zero row and an uncorrectable event,
    and a single-bit error a corrected row and a correctable event, in both halves."""
    rng = random.Random(3)
    bench = Bench(dut, 3, ready_rate=0.0, error_ready=0.3)
    await bench.start()
    items = [make_item(rng, 1, 40, 0, 64), make_item(rng, 0, 41, 1, 64),
             make_item(rng, 1, 41, 2, 64), make_item(rng, 0, 42, 0, 64)]
    first_two = all_beats(items[:2])
    await bench.drive(first_two)
    await bench.clock.cycles(20)
    assert int(dut.full_q.value) == 0b11, "both halves should hold an item"

    # Flip bits behind the output queue's reach, which holds the header and three rows
    flips = {(0, 0, 5): 0b11, (0, 2, 9): 0b101, (0, 1, 12): 0b1, (0, 1, 20): 0b1100,
             (1, 1, 3): 0b11, (1, 0, 7): 0b10}
    poisoned = {}
    for (half, part, address), mask in flips.items():
        word = stored_word(dut, half, part, address)
        word.value = int(word.value) ^ mask
        kind = "uncorrectable" if bin(mask).count("1") == 2 else "correctable"
        poisoned[(half, address)] = kind
        dut._log.info("half %d part %d row address %d: %s error planted", half, part, address,
                      kind)

    bench.ready_rate = 0.7
    await bench.drive(all_beats(items[2:]))
    expected, events = expected_stream(items, poisoned)
    await bench.wait_received(len(expected), "poisoned items")
    await bench.clock.cycles(50)
    bench.check(expected, events)
    dut._log.info("%d beats and %d events match the model", len(expected), len(events))


@cocotb.test()
async def reset_mid_item(dut):
    """Reset while one half is written and the other read, then a header offered in the first
    cycle after reset and a clean run."""
    rng = random.Random(4)
    bench = Bench(dut, 4, valid_rate=0.9, ready_rate=0.3)
    await bench.start()
    items = level_items(rng, (64,), 2)
    beats = all_beats(items)
    driver = cocotb.start_soon(bench.drive(beats))

    # Wait for a writer inside an item while the reader is inside another
    def both_busy():
        return (int(dut.in_item_q.value) and int(dut.reading_q.value)
                and int(dut.write_half_q.value) != int(dut.read_half_q.value)
                and len(bench.received) > 10)
    await bench.watchdog.wait_for(both_busy, "writer and reader both inside an item")
    driver.cancel()
    await bench.clock.assert_reset()
    dut.in_valid_i.value = 0
    before = len(bench.received)
    expected, _ = expected_stream(items)
    bench.check(expected[:before], received=bench.received[:before])
    dut._log.info("reset after %d beats in and %d out, all in order", bench.taken, before)
    for _ in range(6):
        await ReadOnly()
        for name in ("in_ready_o", "out_valid_o", "error_valid_o"):
            assert not int(getattr(dut, name).value), f"{name} high in reset"
        await FallingEdge(dut.clk_i)

    # Offer the first header from the first cycle after reset, before any initialization
    after = level_items(rng, (64,), 2)
    after_beats = all_beats(after)
    await bench.clock.release_reset()
    dut.in_valid_i.value = 1
    dut.in_data_i.value = PKG.encode("row_beat_t", after_beats[0])
    await ReadOnly()
    assert not int(dut.in_ready_o.value), "beat taken in the first cycle after reset"
    bench.valid_rate = 1.0
    bench.ready_rate = 0.6
    await bench.drive(after_beats)
    expected, events = expected_stream(after)
    await bench.wait_received(before + len(expected), "run after reset")
    bench.check(expected, events, received=bench.received[before:])
    dut._log.info("%d beats after the reset match the model", len(expected))

"""Error spans of derived data"""

from dataclasses import dataclass

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly

from nspmodel import Model
from nspmodel.packets import build_packet
from nspmodel.plan import compute_plan
from nsptb.bench import Bench
from nsptb.bringup import BEAT_BYTES, DATA_BASE, beam_stride, bring_up, wait_applied
from nsptb.clocking import value_of
from nsptb.faultmemory import FaultMemory
from nsptb.invariants import close_log, compare_rows, drain_log
from nsptb.monitors import HostRingReader, RowStreamMonitor
from nsptb.packets import PacketStream
from nsptb.ramfault import WrapperWord, find
from nsptb.svpackage import nsp_pkg
from tb_datapath import (DESCRIPTOR_BYTES, GRAIN_SAMPLES, NOISE_MEAN, NOISE_SIGMA, RING_BASE,
                         RING_SLOTS, expected_items)
from tb_e2e import search_config

BEAMS = 2
HEALTHY = 0
FAULTED = 1
DOUBLE_BIT = (0, 1)
CYCLE_LIMIT = 6_000_000
IDLE_LIMIT = 60_000
RESET_CYCLES = 8
STATUS_POLL = 500
EPOCH_BUSY_LSB = 12
EPOCH_BUSY_MASK = 0xF
IDLE_LIMIT_CYCLES = 200_000
PROGRESS_CYCLES = 20_000
WATCH_LIMIT = 50_000
DRAIN_WRITES = 16
ERR_LIMIT_OFF = 0xFFFF

# Candidate threshold of S/N 1 in Q10.6, so that noise alone gives a hit on most row-samples and
# any changed window or noise estimate shows in the hits
HIT_THRESHOLD = 1 * 64

# Events of a run that has hits on noise but is not read fast enough to write every candidate
IGNORED = {("ErrCandOverflow", "UnitCand")}

# Boxcar area of level 0 at D = 64 (External memory, Boxcar area): 64 searched rows, three tail
# entries a beat over 8 slots, then nine ring entries a beat over 64 slots
LEVEL0_ROWS = 64
TAIL_ENTRIES = 3
TAIL_SLOTS = 8
RING_ENTRIES = 9
RING_SLOTS_LEVEL0 = 64
WIDEST_ITEMS = 32

# RAM wrappers behind the ECC wrappers of the planted words. Bank 0 of a stage buffer holds high
# halves, part 0 is the first slice of an item buffer word, and lane 0 is the first SECDED word
# of a level-0 state record.
STAGE_BUFFER_RAM = ("u_far.u_buffers.gen_buffer.gen_buffer[{buffer}].gen_bank.gen_bank[0]."
                    "u_ram.u_low.u_ram")
PAIR_RAM = "u_far.u_pair.u_ram.u_ram"
ITEM_BUFFER_RAM = "u_far_items.gen_half.gen_half[{half}].gen_part.gen_part[0].u_ram.u_ram"
RECORD_RAM = "u_boxcar.u_record.gen_level.gen_level[0].gen_lane.gen_lane[0].u_ram.u_ram"


@dataclass
class Case:
    """Geometry and length of one derived-span case."""

    channels: int
    delay: int
    grains: int
    seed: int

    def config(self):
        return search_config(BEAMS, self.channels, self.delay, seed=self.seed,
                             cand_threshold=HIT_THRESHOLD)


class HitStreamMonitor:
    """Watches the boxcar's hit output (hit_beat_t) and groups the hits by item."""

    def __init__(self, dut, clock, watchdog=None):
        self.clock = clock
        self.watchdog = watchdog
        self.package = nsp_pkg()
        self.valid = dut.u_boxcar.out_valid_o
        self.ready = dut.u_boxcar.out_ready_i
        self.data = dut.u_boxcar.out_data_o
        self.items = []

    def start(self):
        cocotb.start_soon(self._run())

    async def _run(self):
        while True:
            await FallingEdge(self.clock.clk)
            await ReadOnly()
            if self.clock.in_reset or not (value_of(self.valid) and value_of(self.ready)):
                continue
            raw = value_of(self.data)
            if raw is None:
                raise AssertionError(f"hit data has X bits at cycle {self.clock.cycle}")
            beat = self.package.decode("hit_beat_t", raw)
            if beat["is_header"]:
                self.items.append({"header": beat["header"], "hits": []})
            elif not self.items:
                raise AssertionError(f"hit before any item header at cycle {self.clock.cycle}")
            else:
                self.items[-1]["hits"].append((beat["row"], beat["sample"], beat["width"],
                                               beat["snr"], beat["last"]))
            if self.watchdog is not None:
                self.watchdog.progress("hit beat")


def item_key(header):
    return (header["beam"], header["level"], header["grain"])


def row_outputs(items):
    """{(beam, level, grain): rows} of the row stream, without the monitor's own fields."""
    fields = ("subband", "row", "count", "last")
    return {item_key(item["header"]): tuple(tuple(row[name] for name in fields)
                                            + (tuple(row["sample"]),) for row in item["rows"])
            for item in items}


def hit_outputs(items):
    return {item_key(item["header"]): tuple(item["hits"]) for item in items}


# Position of the row number in a row-stream and a hit entry
ROW_FIELD = {"rows": 1, "hits": 0}


@dataclass
class RunOutputs:
    rows: dict
    hits: dict
    items: list
    entries: list
    overflow: int


def differing(reference, faulted, beam):
    """{(grain, level): streams} of the beam's items whose rows or hits differ between two
    runs, or that only one run has."""
    changed = {}
    for name in ("rows", "hits"):
        want = {key: value for key, value in getattr(reference, name).items() if key[0] == beam}
        got = {key: value for key, value in getattr(faulted, name).items() if key[0] == beam}
        for key in want.keys() | got.keys():
            if want.get(key) != got.get(key):
                rows = {entry[ROW_FIELD[name]] for entry in
                        set(want.get(key, ())) ^ set(got.get(key, ()))}
                changed.setdefault((key[2], key[1]), []).append(f"{name} of rows {sorted(rows)}")
    return dict(sorted(changed.items()))


class SpanBench:
    """One design instance that runs the same stimulus twice, error-free and with one planted
    error, with a reset between the two runs."""

    def __init__(self, dut, case):
        self.dut = dut
        self.log = dut._log
        self.case = case
        self.config = case.config()
        self.plan = compute_plan(self.config.channels, self.config.delay,
                                 self.config.top_frequency, self.config.bottom_frequency)
        self.bench = Bench(dut, seed=case.seed, idle_limit=IDLE_LIMIT, cycle_limit=CYCLE_LIMIT)
        self.bench.memory = FaultMemory(dut, self.bench.clock, self.bench.watchdog,
                                        seed=case.seed + 2, max_burst_beats=16,
                                        unique_read_ids=True, write_ids=(0, 1, 2))
        self.monitor = RowStreamMonitor(dut, self.bench.clock, self.bench.watchdog)
        self.hits = HitStreamMonitor(dut, self.bench.clock, self.bench.watchdog)
        rng = np.random.default_rng(case.seed)
        sigma_units = rng.normal(0.0, 1.0, size=(BEAMS, self.config.channels,
                                                 case.grains * GRAIN_SAMPLES))
        power = np.clip(np.round(NOISE_MEAN + NOISE_SIGMA * sigma_units), 0, 65535)
        self.power = power.astype(np.uint16)
        self.expected = None
        self.label = "reference"

    async def start(self):
        self.bench.start()
        self.monitor.start()
        self.hits.start()
        self.bench.memory.add_client("ring", RING_BASE, RING_BASE + RING_SLOTS * DESCRIPTOR_BYTES)
        cocotb.start_soon(self._progress())
        await self.bench.reset()
        await self.bench.wait_init()

    async def _progress(self):
        while True:
            await self.bench.clock.cycles(PROGRESS_CYCLES)
            self.log.info("%s run, cycle %d: %d row-stream items, %d hit-stream items",
                          self.label, self.bench.clock.cycle, len(self.monitor.items),
                          len(self.hits.items))

    async def restart(self):
        """Reset the block between the two runs and wait for its initialization."""
        await self.bench.clock.assert_reset()
        await self.bench.clock.cycles(RESET_CYCLES)
        await self.bench.clock.release_reset()
        await self.bench.wait_init()

    def region(self, beam):
        low = DATA_BASE + beam * beam_stride(self.plan)
        return low

    async def run(self, label, plant=None):
        """Bring the beams up, send every grain, wait until no item is in flight and return
        the run's outputs and error log. plant starts with the run and plants its error."""
        bench = self.bench
        self.label = label

        # Stop the patrol scrub, which could find the planted word first, and keep the beam
        # out of quarantine when one word gives an event on every read
        await bench.registers.write("SCRUB_INTERVAL", 0)
        await bench.registers.write("ERR_LIMIT", ERR_LIMIT_OFF)
        ring = HostRingReader(bench.registers, bench.memory, bench.clock, RING_BASE, RING_SLOTS,
                              watchdog=bench.watchdog)
        await ring.configure()
        epoch = await bring_up(bench, self.config, self.plan)
        first_row_item = len(self.monitor.items)
        first_hit_item = len(self.hits.items)
        stream = PacketStream(beams=BEAMS, channels=self.config.channels, span=self.config.span,
                              seed=self.case.seed, power=self.power)
        packets = stream.ordered(self.case.grains)
        if self.expected is None:
            built = [build_packet(packet.beam, packet.first_channel, packet.sequence,
                                  packet.power) for packet in packets]
            results = Model(self.config, plan=self.plan, epoch=epoch).run(built)
            self.expected = expected_items(results.row_beats)
            self.log.info("model: %d items of %d grains", len(self.expected), self.case.grains)
        if plant is not None:
            cocotb.start_soon(plant.run(self, first_row_item))
        ring.start()
        sender = cocotb.start_soon(bench.axis.send(packets, stream))
        await wait_applied(bench, sender)
        assert await sender, "reset cut the packet input short"
        self.log.info("%s run: %d grains sent at cycle %d", label, self.case.grains,
                      bench.clock.cycle)

        # Wait for every item, then until no epoch has items in flight
        count = len(self.expected)
        await bench.watchdog.wait_for(
            lambda: len(self.monitor.items) - first_row_item >= count and not self._partial(),
            f"{count} row-stream items of the {label} run")
        start = bench.clock.cycle
        while (await bench.registers.read("STATUS")) >> EPOCH_BUSY_LSB & EPOCH_BUSY_MASK:
            assert bench.clock.cycle - start < IDLE_LIMIT_CYCLES, \
                f"items still in flight {IDLE_LIMIT_CYCLES} cycles after the last row"
            await bench.clock.cycles(STATUS_POLL)
        ring.running = False
        await ring.drain()
        await close_log(bench)
        entries, overflow = await drain_log(bench)
        items = self.monitor.items[first_row_item:]
        hit_items = self.hits.items[first_hit_item:]
        self.log.info("%s run ended at cycle %d: %d items, %d hits, %d descriptors, %d log "
                      "entries", label, bench.clock.cycle, len(items),
                      sum(len(item["hits"]) for item in hit_items), len(ring.descriptors),
                      len(entries))
        return RunOutputs(row_outputs(items), hit_outputs(hit_items), items, entries, overflow)

    def _partial(self):
        items = self.monitor.items
        return bool(items) and bool(items[-1]["rows"]) and not items[-1]["rows"][-1]["last"]


async def header_seen(span, first_item, beam, grain, level):
    """Wait until the row stream into the boxcar has shown the item's header."""
    def seen():
        return any(item_key(item["header"]) == (beam, level, grain)
                   for item in span.monitor.items[first_item:])
    await span.bench.watchdog.wait_for(seen, f"item of beam {beam} grain {grain} level {level}")


async def far_input(span, beam, grain, level, rows=False):
    """Wait until the far engine takes the item's header at its input, or with rows set, the
    item's first stage-6 row."""
    far = span.dut.u_far
    clock = span.bench.clock
    package = nsp_pkg()
    header = False
    while True:
        await FallingEdge(clock.clk)
        await ReadOnly()
        if clock.in_reset or not (value_of(far.in_valid_i) and value_of(far.in_ready_o)):
            continue
        beat = package.decode("row_beat_t", value_of(far.in_data_i))
        if beat["is_header"]:
            header = item_key(beat["header"]) == (beam, level, grain)
            if header and not rows:
                return
        elif header:
            return


class WordPlant:
    """One word of an nsp_ram_1rw behind an ECC wrapper, poisoned with two bits right after a
    chosen write, with the reads that then see it counted until the word is written again."""

    def __init__(self, beam, grain, level):
        self.beam = beam
        self.grain = grain
        self.level = level
        self.place = None
        self.planted = None
        self.reads = 0
        self.read_cycles = []
        self.rewritten = None

    def describe(self):
        return (f"{self.place} word {self.planted[1]} at cycle {self.planted[2]}"
                if self.planted else "no word")

    async def _poison(self, span, ram, address):
        """Flip two bits of the word at the falling edge after its write, then count reads."""
        clock = span.bench.clock
        await FallingEdge(clock.clk)
        WrapperWord(ram, address).flip(DOUBLE_BIT)
        self.planted = (ram, address, clock.cycle)
        span.log.info("planted bits %s in %s word %d at cycle %d", DOUBLE_BIT, self.place,
                      address, clock.cycle)
        for _ in range(WATCH_LIMIT):
            await ReadOnly()
            if value_of(ram.req_i) and value_of(ram.addr_i) == address:
                if value_of(ram.write_i):
                    self.rewritten = clock.cycle
                    break
                self.reads += 1
                self.read_cycles.append(clock.cycle)
            await FallingEdge(clock.clk)
        span.log.info("%s word %d read %d times (cycles %s) before %s", self.place, address,
                      self.reads, self.read_cycles,
                      f"its rewrite at cycle {self.rewritten}" if self.rewritten
                      else f"{WATCH_LIMIT} cycles had passed")


async def next_write(clock, rams, accept):
    """Wait for a write to one of the RAMs that accept(index, address) takes, and return the
    RAM's index and the address."""
    while True:
        await FallingEdge(clock.clk)
        await ReadOnly()
        if clock.in_reset:
            continue
        for index, ram in enumerate(rams):
            if value_of(ram.req_i) and value_of(ram.write_i):
                address = value_of(ram.addr_i)
                if accept(index, address):
                    return index, address


class StageBufferPlant(WordPlant):
    """A high-half word of the far engine's stage buffers, written by a chosen item.

    With merged set, the word is the first that the item's first far stage writes into the
    buffer that its input did not use, so that the final stage reads it and the history writer
    may store it. Otherwise it is the first stage-6 row of the item."""

    def __init__(self, beam, grain, level, merged):
        super().__init__(beam, grain, level)
        self.merged = merged

    async def run(self, span, first_item):
        rams = [find(span.dut, STAGE_BUFFER_RAM.format(buffer=buffer)) for buffer in range(2)]
        clock = span.bench.clock
        await far_input(span, self.beam, self.grain, self.level, rows=True)
        span.log.info("far engine took the first row of beam %d grain %d level %d at cycle %d",
                      self.beam, self.grain, self.level, clock.cycle)

        # Let the writes of the item before drain, which end within the merge pipeline's depth
        await clock.cycles(DRAIN_WRITES)
        buffer, address = await next_write(clock, rams, lambda index, address: True)
        if self.merged:
            taken = buffer
            buffer, address = await next_write(clock, rams, lambda index, address: index != taken)
        self.place = f"stage buffer {buffer} high bank"
        await self._poison(span, rams[buffer], address)


class PairBufferPlant(WordPlant):
    """A word of the far engine's level-2 pair buffer, written by an even level-2 item and read
    by the odd item after it."""

    async def run(self, span, first_item):
        ram = find(span.dut, PAIR_RAM)
        share = 2 * nsp_pkg().constants["MaxBeamChannels"] // BEAMS
        low = self.beam * share
        await far_input(span, self.beam, self.grain, 2)
        span.log.info("far engine took the header of beam %d grain %d level 2 at cycle %d",
                      self.beam, self.grain, span.bench.clock.cycle)
        _, address = await next_write(span.bench.clock, [ram],
                                      lambda index, address: low <= address < low + share)
        self.place = "pair buffer"
        await self._poison(span, ram, address)


class ItemBufferPlant(WordPlant):
    """A word of the item buffer between the far engine and the boxcar, written for one row of
    a chosen item and read once when the boxcar takes the row. Rows are written in stream
    order, so the row is chosen by counting the item's writes."""

    def __init__(self, beam, grain, level, row):
        super().__init__(beam, grain, level)
        self.row = row

    async def run(self, span, first_item):
        rams = [find(span.dut, ITEM_BUFFER_RAM.format(half=half)) for half in range(2)]
        dut = span.dut
        clock = span.bench.clock
        package = nsp_pkg()
        while True:
            await FallingEdge(clock.clk)
            await ReadOnly()
            if clock.in_reset or not (value_of(dut.far_to_boxcar_in_valid)
                                      and value_of(dut.far_to_boxcar_in_ready)):
                continue
            beat = package.decode("row_beat_t", value_of(dut.far_to_boxcar_in_data))
            if beat["is_header"] and item_key(beat["header"]) == (self.beam, self.level,
                                                                  self.grain):
                break
        half, address = await next_write(clock, rams, lambda index, address: True)
        for _ in range(self.row):
            half, address = await next_write(clock, rams, lambda index, address: index == half)
        self.place = f"item buffer half {half}"
        await self._poison(span, rams[half], address)


class RecordPlant(WordPlant):
    """The first SECDED word of one row's boxcar state record, poisoned after the item before
    the chosen one has written it back."""

    def __init__(self, beam, grain, row):
        super().__init__(beam, grain, 0)
        self.row = row

    async def run(self, span, first_item):
        ram = find(span.dut, RECORD_RAM)
        address = self.beam * span.config.delay + self.row
        await header_seen(span, first_item, self.beam, self.grain - 1, 0)
        await next_write(span.bench.clock, [ram], lambda index, written: written == address)
        self.place = f"level-0 state record of row {self.row}"
        await self._poison(span, ram, address)


class BeatPlant:
    """One beat of the boxcar area in external memory, returned with two flipped bits to the
    first read of it after the row stream shows a chosen item."""

    def __init__(self, beam, after_grain, beat, place):
        self.beam = beam
        self.after_grain = after_grain
        self.beat = beat
        self.place = place
        self.entry = None

    def describe(self):
        return f"{self.place}, beat {self.beat} of beam {self.beam}'s region"

    async def run(self, span, first_item):
        await header_seen(span, first_item, self.beam, self.after_grain, 0)
        low = span.region(self.beam) + self.beat * BEAT_BYTES
        self.entry = span.bench.memory.flip_range(low, low + BEAT_BYTES, DOUBLE_BIT, 1,
                                                  written_only=True)
        span.log.info("armed a double-bit flip on the next read of %s at cycle %d",
                      self.describe(), span.bench.clock.cycle)

    @property
    def reads(self):
        return 0 if self.entry is None else 1 - self.entry["left"]


def level0_tail_beat(grain, row):
    beats = -(-LEVEL0_ROWS // TAIL_ENTRIES)
    return beats * (grain % TAIL_SLOTS) + row // TAIL_ENTRIES


def level0_ring_beat(grain, row):
    tails = -(-LEVEL0_ROWS // TAIL_ENTRIES) * TAIL_SLOTS
    beats = -(-LEVEL0_ROWS // RING_ENTRIES)
    return tails + beats * (grain % RING_SLOTS_LEVEL0) + row // RING_ENTRIES


def log_problems(span, runs, plant, kind, unit, extra=()):
    """Check the faulted run's log and outputs against the reference run.

    The planted error must give exactly one entry of its kind and unit, on the faulted beam,
    and every grain whose output differs must lie inside that entry or an entry of the kinds in
    extra that the same beam logged. The healthy beam must not change."""
    reference, faulted = runs
    log = span.log
    problems = []
    if plant.reads == 0:
        problems.append(f"the planted {plant.describe()} was never read, so the case tests "
                        f"nothing")
    stray = [entry for entry in reference.entries if (entry.kind, entry.unit) not in IGNORED]
    if stray or reference.overflow:
        problems.append(f"the reference run logged {[str(entry) for entry in stray]}, "
                        f"LOG_OVERFLOW {reference.overflow}")
    if faulted.overflow:
        problems.append(f"LOG_OVERFLOW is {faulted.overflow} after the faulted run")
    logged = [entry for entry in faulted.entries if (entry.kind, entry.unit) == (kind, unit)]
    mine = [entry for entry in logged if entry.beam == FAULTED]
    if len(mine) != 1 or len(logged) != 1:
        problems.append(f"{len(mine)} {kind} {unit} entries of beam {FAULTED} and "
                        f"{len(logged) - len(mine)} of other beams, expected one of beam "
                        f"{FAULTED}: {[str(entry) for entry in logged]}")
    related = [entry for entry in faulted.entries
               if entry.beam == FAULTED and (entry.kind, entry.unit) in extra]
    others = [entry for entry in faulted.entries
              if (entry.kind, entry.unit) not in IGNORED | {(kind, unit)} | set(extra)]
    if others:
        problems.append(f"entries that the planted error does not explain: "
                        f"{[str(entry) for entry in others]}")
    for entry in mine + related:
        log.info("faulted run log entry: %s", entry)

    # Compare both beams' outputs with the reference run
    healthy = differing(reference, faulted, HEALTHY)
    if healthy:
        problems.append(f"beam {HEALTHY} items (grain, level) {list(healthy)[:10]} differ from "
                        f"the error-free run")
    changed = differing(reference, faulted, FAULTED)
    log.info("beam %d items (grain, level) that differ from the error-free run, with the "
             "streams that differ: %s", FAULTED,
             "; ".join(f"{key} {', '.join(names)}" for key, names in changed.items()) or "none")
    if not changed:
        log.info("the poisoned word changed no output of beam %d, so only the beam and unit of "
                 "its entry are checked", FAULTED)
    elif len(mine) == 1:
        spans = mine + related
        outside = [key for key in changed if not any(entry.covers(key[0]) for entry in spans)]
        if outside:
            covered = ", ".join(f"{entry.kind} {entry.first} to {entry.last}" for entry in spans)
            problems.append(f"beam {FAULTED} items (grain, level) {outside} differ from the "
                            f"error-free run outside the logged grains ({covered})")
    for problem in problems:
        log.error("%s", problem)
    return problems


async def run_case(dut, case, plant, kind, unit, extra=()):
    """Run the case error-free, reset, run it again with the plant and check the outcome."""
    span = SpanBench(dut, case)
    await span.start()
    reference = await span.run("reference")
    model_problems = compare_rows(span.expected, reference.items, {HEALTHY, FAULTED}, span.log)
    assert not model_problems, f"reference run against the model: {model_problems[0]}"
    hits = sum(len(hits) for hits in reference.hits.values())
    span.log.info("reference run: rows equal the model, %d hits in %d items", hits,
                  len(reference.hits))
    await span.restart()
    faulted = await span.run("faulted", plant)
    problems = log_problems(span, (reference, faulted), plant, kind, unit, extra)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


@cocotb.test()
async def far_stage_buffer_input_word(dut):
    """A double-bit error in the first high-half stage buffer word written after beam 1's
    level-1 item of grain 3 passes its first stage-6 row, at 256 channels and D = 64, where two
    far stages run. The item before it is beam 1's level-0 item, so the word belongs to beam 1
    whichever of the two wrote it. On the RTL of this tree it is a word of the level-0 item."""
    plant = StageBufferPlant(FAULTED, 3, 1, merged=False)
    await run_case(dut, Case(256, 64, 16, 71), plant, "ErrUncorrectable", "UnitFar")


@cocotb.test()
async def far_stage_buffer_merged_word(dut):
    """A double-bit error in the stage buffer word that holds a first-stage far row of beam 1,
    grain 3, level 0, which the final stage reads and the history writer stores for later
    items."""
    plant = StageBufferPlant(FAULTED, 3, 0, merged=True)
    await run_case(dut, Case(256, 64, 16, 72), plant, "ErrUncorrectable", "UnitFar")


@cocotb.test()
async def far_pair_buffer_word(dut):
    """A double-bit error in a pair buffer word of beam 1, written by the even level-2 item of
    grain 4 and read by the odd item of grain 5, at 128 channels and D = 64."""
    plant = PairBufferPlant(FAULTED, 4, 2)
    await run_case(dut, Case(128, 64, 40, 73), plant, "ErrUncorrectable", "UnitFar")


@cocotb.test()
async def far_item_buffer_word(dut):
    """A double-bit error in the item buffer word of row 10 of beam 1, grain 12, level 0, at
    64 channels, which the boxcar keeps in its tails and prefixes as value 0 and count 0. Row 0
    would show nothing, because zero-DM subtraction leaves it near 0 and without hits."""
    plant = ItemBufferPlant(FAULTED, 12, 0, row=10)
    await run_case(dut, Case(64, 64, 56, 77), plant, "ErrUncorrectable", "UnitFar")


@cocotb.test()
async def boxcar_record_word(dut):
    """A double-bit error in the state record of row 10 of beam 1, read by the item of grain
    12, at 64 channels. The row restarts its prefixes and reseeds its noise estimate."""
    plant = RecordPlant(FAULTED, 12, 10)
    await run_case(dut, Case(64, 64, 56, 74), plant, "ErrUncorrectable", "UnitBoxcar",
                   extra={("ErrPrefixRestart", "UnitBoxcar")})


@cocotb.test()
async def boxcar_tail_beat(dut):
    """A double-bit error in the tail beat of rows 9 to 11 of beam 1, grain 10, on its read at
    lag 2 by the item of grain 12, at 64 channels."""
    grain = 10
    plant = BeatPlant(FAULTED, grain + 1, level0_tail_beat(grain, 10),
                      f"level-0 tail beat of grain {grain}")
    await run_case(dut, Case(64, 64, 24, 75), plant, "ErrUncorrectable", "UnitMem")


@cocotb.test()
async def noise_lagged_prefix_beat(dut):
    """A double-bit error in the prefix ring beat of rows 9 to 17 of beam 1, grain 6, on its
    read at lag 32 by the item of grain 38, which takes the lagged item of the noise update
    from it, at 64 channels."""
    grain = 6
    plant = BeatPlant(FAULTED, grain + WIDEST_ITEMS - 4, level0_ring_beat(grain, 10),
                      f"level-0 prefix ring beat of grain {grain}")
    await run_case(dut, Case(64, 64, 56, 76), plant, "ErrUncorrectable", "UnitMem")

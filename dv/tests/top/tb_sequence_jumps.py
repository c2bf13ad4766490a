"""Confirmed sequence jumps and the sequence wrap"""

from collections import Counter

import cocotb
import numpy as np

from nspmodel import Model
from nspmodel.boxcar import near_threshold
from nspmodel.cluster import time_difference
from nspmodel.config import GRAIN_SAMPLES, register_values
from nspmodel.dedisperse import Pulse
from nspmodel.errlog import LOG_SPAN_MAX, coalesce, ingest_events
from nspmodel.plan import compute_plan
from nsptb.bench import Bench
from nsptb.bringup import (DATA_BASE, beam_stride, bring_up, commit, epoch_of, load_plan,
                           set_regions, wait_applied, write_enables)
from nsptb.invariants import compare_rows, drain_log, read_counter
from nsptb.monitors import HostRingReader, RowStreamMonitor
from nsptb.packets import PacketStream
from tb_census import finish, garbage_fill
from tb_datapath import (DESCRIPTOR_BYTES, RING_BASE, RING_SLOTS, check_descriptors,
                         check_triggers, expected_items, pulse_power, run_config)
from tb_derived_spans import HitStreamMonitor, level0_tail_beat
from tb_e2e import search_config

CHANNELS = 64
DELAY = 64
GRAIN_SPACE = 1 << 32
SEQUENCE_SPACE = 1 << 32
STATE_QUARANTINE = 3
EPOCH_BUSY_LSB = 12
EPOCH_BUSY_MASK = 0xF
SETTLE_POLL = 2000
SETTLE_LIMIT = 400_000
CYCLE_LIMIT = 3_000_000
BEAT_BYTES = 64
TAIL_SAMPLES = 8
COUNT_MASK = 0x3FFFF
TAIL_ENTRIES = 3
TAIL_ENTRY_BITS = 16 * TAIL_SAMPLES + 18
LOG_POLL = 16
LOG_CLOSE_LIMIT = 200_000
ERROR_KINDS = ("ErrUncorrectable", "ErrReadResponse", "ErrStall")

# Case A: rounds before the idle time, and the first round after it
HISTORY_ROUNDS = 3
JUMP_SEQUENCE = 103
ROUNDS_AFTER_JUMP = 6

# Case B: the sequence s whose next round is the new head
FAR_SEQUENCE = 1000
HEAD_ROUNDS = 2
ROUNDS_AFTER_HEAD = 6

# Case C: four frames of two beams, the round of the geometry change and the new geometry
FRAME_GRAINS = 4
SEARCH_ROUNDS = 4
OFF_ROUNDS = 12
CHANGE_SEQUENCE = 20
NEW_SEQUENCE = 32
NEAR_SEQUENCE = 28
NEW_ROUNDS = 6

# Sequence wrap: a first round 16 below 2^32 and a search on noise at S/N 2
WRAP_FIRST = SEQUENCE_SPACE - 16
WRAP_ROUNDS = 24
HIT_THRESHOLD = 2 * 64
IGNORED = {("ErrCandOverflow", "UnitCand")}

# Triggers across the wrap of the 35-bit sample time, pulses as (beam, sweep, width, end, S/N)
TIME_SPACE = 1 << 35
LINK_SWEEP = 8
LINK_TIME = 8
TRIGGER_HOLDOFF = 30
CANDIDATE_COUNTERS = ("CountCandidates", "CountCandOverflow", "CountTriggers",
                      "CountTriggerHoldoff", "CountTriggerOverflow")
HOLDOFF_FIRST = SEQUENCE_SPACE - 48
HOLDOFF_ROUNDS = 144
HOLDOFF_PULSES = ((0, DELAY // 4, 4, TIME_SPACE - 29, 25.0),
                  (0, DELAY // 4, 4, 323, 25.0))

# Two forward jumps of about 2^30 sequences, after which the first trigger's hold-off end lies
# more than 2^34 samples behind the second trigger. Segments are (first sequence, rounds).
LAPSE_SEGMENTS = ((4_096, 60), (1_073_747_255, 12), (2_147_492_861, 96))
LAPSE_PULSES = ((0, DELAY // 4, 4, 33_123, 25.0), (0, DELAY // 4, 4, 17_179_943_243, 25.0))

# Four forward jumps of 2^30 sequences, a whole wrap of the sample time, after which the second
# trigger lies a few samples before the first one's hold-off end modulo 2^35
WRAP_LAPSE_SEGMENTS = ((4_096, 60), ((1 << 30) + 4_096, 12), ((2 << 30) + 4_096, 12),
                       ((3 << 30) + 4_096, 12), (SEQUENCE_SPACE + 4_097, 96))
WRAP_LAPSE_PULSES = ((0, DELAY // 4, 4, 33_123, 25.0), (0, DELAY // 4, 4, 33_131, 25.0))

# Keep the eight gap grains that a jump releases from counting as a stall
JUMP_STALL_GRAINS = 64

# A forward jump that stops short of the longest hold-off's end. The second pulse comes before
# the end and the third after it.
SHORT_JUMP_HOLDOFF = 0xFFFF
SHORT_JUMP_SEGMENTS = ((4_096, 60), (12_257, 132))
SHORT_JUMP_PULSES = ((0, DELAY // 4, 4, 33_123, 25.0), (0, DELAY // 4, 4, 98_411, 25.0),
                     (0, DELAY // 4, 4, 98_698, 25.0))

# Pulses of the longer search at every level. Before the wrap a trigger holds off the next
# one, a cluster spans the wrap, the trigger after it comes exactly TRIGGER_HOLDOFF samples
# later, and after the wrap a trigger holds off one that comes a sample too early.
SEARCH_WRAP_FIRST = SEQUENCE_SPACE - 160
SEARCH_WRAP_ROUNDS = 288
SEARCH_WRAP_PULSES = ((0, 192, 16, TIME_SPACE - 900, 25.0),
                      (0, 16, 1, TIME_SPACE - 700, 18.0), (0, 56, 1, TIME_SPACE - 680, 18.0),
                      (0, 96, 8, TIME_SPACE - 450, 25.0), (0, 40, 4, TIME_SPACE - 200, 20.0),
                      (0, 16, 8, 4, 25.0), (0, 60, 1, 26, 19.0),
                      (0, 30, 4, 200, 20.0), (0, 58, 1, 225, 19.0),
                      (0, 96, 8, 400, 25.0), (0, 192, 16, 700, 25.0))


def words(packet):
    return [word for word, _ in packet.beats()]


def wrapped(items):
    """The model's items with grains and prime starts taken modulo 2^32, as the block's 32-bit
    grain index shows them."""
    for item in items:
        item["header"]["grain"] %= GRAIN_SPACE
        item["header"]["prime_start"] %= GRAIN_SPACE
    return items


def start_bench(dut, seed, power_up=False):
    """Bench and row monitor, with external memory that reads as random power-up words where
    it was never written when power_up is set."""
    options = {"fill": garbage_fill(seed)} if power_up else None
    bench = Bench(dut, seed=seed, cycle_limit=CYCLE_LIMIT, memory_options=options)
    monitor = RowStreamMonitor(dut, bench.clock, bench.watchdog)
    return bench, monitor


async def reset(bench, monitor):
    bench.start()
    monitor.start()
    await bench.reset()
    await bench.wait_init()


async def send(bench, packets, what):
    bench.log.info("sending %s: %d packets from sequence %d", what, len(packets),
                   packets[0].sequence % SEQUENCE_SPACE)
    assert await bench.axis.send(packets), f"reset cut {what} short"


async def settle(bench, monitor):
    """Wait until no item is in flight and the row stream has been quiet for a poll."""
    start = bench.clock.cycle
    beats = None
    while True:
        status = await bench.registers.read("STATUS")
        busy = status >> EPOCH_BUSY_LSB & EPOCH_BUSY_MASK
        if not busy and beats == len(monitor.beats):
            break
        assert bench.clock.cycle - start < SETTLE_LIMIT, \
            f"items still in flight {SETTLE_LIMIT} cycles after the input stopped"
        beats = len(monitor.beats)
        bench.watchdog.progress("items in flight")
        await bench.clock.cycles(SETTLE_POLL)
    bench.log.info("idle at cycle %d: %d row-stream items seen", bench.clock.cycle,
                   len(monitor.items))


async def beam_states(bench, beams):
    """(BEAM_STATE, BEAM_PRIME_START) of each beam."""
    states = []
    for beam in beams:
        await bench.registers.write("BEAM_SELECT", beam)
        states.append((await bench.registers.read("BEAM_STATE"),
                       await bench.registers.read("BEAM_PRIME_START")))
    bench.log.info("beam states and prime starts: %s", states)
    return states


async def read_log(bench):
    """Close every open entry with LOG_CLOSE and pop the queue until the command is done, as
    it waits for room while the queue is full."""
    registers = bench.registers
    await registers.write("LOG_CLOSE", 1)
    start = bench.clock.cycle
    entries = []
    while True:
        found, overflow = await drain_log(bench)
        entries += found
        if not await registers.read("LOG_CLOSE") and not await registers.read("LOG_LEVEL"):
            return entries, overflow
        assert bench.clock.cycle - start < LOG_CLOSE_LIMIT, \
            f"LOG_CLOSE still reads 1 after {LOG_CLOSE_LIMIT} cycles"
        await bench.clock.cycles(LOG_POLL)


def memory_errors(entries, overflow):
    """Read errors and stalls in the log, and any lost event, none of which the case may
    raise."""
    problems = []
    found = [entry for entry in entries if entry.kind in ERROR_KINDS]
    if found:
        counts = Counter((entry.kind, entry.unit) for entry in found)
        events = sum(entry.count for entry in found)
        problems.append(f"{len(found)} log entries of {dict(counts)} with {events} events, "
                        f"first {found[0]}, expected none")
    if overflow:
        problems.append(f"LOG_OVERFLOW {overflow}")
    return problems


def log_against_model(entries, results, config, first_grain=0):
    """Every log entry equals one of the model's ingest entries from first_grain on, compared
    as a multiset."""
    events = [event for event in results.events if event.grain >= first_grain]
    expected = coalesce(ingest_events(events, config.grains_per_span), LOG_SPAN_MAX)
    fields = ("kind", "unit", "beam", "first", "last", "count", "detail")
    seen = Counter(tuple(getattr(entry, name) for name in fields) for entry in entries)
    wanted = Counter(tuple(getattr(entry, name) % GRAIN_SPACE if name in ("first", "last")
                           else getattr(entry, name) for name in fields) for entry in expected)
    problems = [f"model log entry not in the log: {entry}" for entry in wanted - seen]
    problems += [f"log entry not in the model: {entry}" for entry in seen - wanted]
    return problems


def quarantined(states):
    return [beam for beam, (state, _) in enumerate(states) if state == STATE_QUARANTINE]


@cocotb.test()
async def jump_reads_no_unwritten_history(dut):
    """One beam searches rounds 0 to 2 with power-up words in every unwritten memory beat, the
    block goes idle, and the input goes on from round 103. The first packet confirms the jump
    at once. The released rounds 3 to 10 are gaps of the beam's old timeline, so their reads of
    history before grain 0 raise no event, and the beam primes at grain 103 and searches."""
    seed = 81
    config = run_config(1, CHANNELS, DELAY, seed)
    plan = compute_plan(config.channels, config.delay, config.top_frequency,
                        config.bottom_frequency)
    bench, monitor = start_bench(dut, seed, power_up=True)
    await reset(bench, monitor)
    await bench.registers.write("STALL_GRAINS", 0)
    epoch = await bring_up(bench, config, plan)

    # Model the history rounds, the idle time and the rounds after the jump
    stream = PacketStream(beams=1, channels=CHANNELS, span=config.span, seed=seed)
    history = stream.ordered(HISTORY_ROUNDS)
    stream.next_sequence = JUMP_SEQUENCE
    after = stream.ordered(ROUNDS_AFTER_JUMP)
    results = Model(config, plan=plan, epoch=epoch).run([words(packet)
                                                         for packet in history + after])
    expected = expected_items(results.row_beats)
    released = sorted({item["header"]["grain"] for item in expected
                       if HISTORY_ROUNDS <= item["header"]["grain"] < JUMP_SEQUENCE})
    dut._log.info("model: %d items, released grains %s with prime start 0, then prime start %d",
                  len(expected), released, JUMP_SEQUENCE)
    assert released, "the model releases no old slot, so the case tests nothing"

    # Search the history, go idle, then jump
    await send(bench, history, "the history rounds")
    status = await wait_applied(bench)
    assert epoch_of(bench, status) == epoch, "the enabling commit took another epoch slot"
    await settle(bench, monitor)
    await send(bench, after, "the rounds after the jump")
    await settle(bench, monitor)

    # Check the log, the beam and the row stream
    entries, overflow = await read_log(bench)
    problems = memory_errors(entries, overflow)
    states = await beam_states(bench, [0])
    if quarantined(states):
        problems.append("beam 0 quarantined after the jump")
    if states[0][1] != JUMP_SEQUENCE:
        problems.append(f"BEAM_PRIME_START {states[0][1]}, expected {JUMP_SEQUENCE}, the first "
                        f"grain of the new head")
    problems += compare_rows(expected, monitor.items, {0}, dut._log)
    problems += log_against_model(entries, results, config)
    finish(dut._log, problems)


@cocotb.test()
async def jump_head_item_empty(dut):
    """Two beams search rounds 0 and 1 and the block goes idle. Beam 0's packet of sequence
    s + 1 is recorded as a jump, beam 1's packet of s + 2 confirms it, and rounds from s + 3
    follow. The new head is round s + 1, which is empty. Both beams prime at grain s + 1, and
    every row of round s + 1 is value 0 and count 0, on the row stream and in the boxcar tail
    entries that its level-0 items write."""
    seed = 82
    config = run_config(2, CHANNELS, DELAY, seed)
    plan = compute_plan(config.channels, config.delay, config.top_frequency,
                        config.bottom_frequency)
    bench, monitor = start_bench(dut, seed)
    await reset(bench, monitor)
    epoch = await bring_up(bench, config, plan)

    # Build rounds 0 and 1, the two jump packets and the rounds after them
    stream = PacketStream(beams=2, channels=CHANNELS, span=config.span, seed=seed)
    history = stream.ordered(HEAD_ROUNDS)
    head = FAR_SEQUENCE + 1
    stream.next_sequence = head
    recorded = stream.ordered(1)[0]
    confirming = stream.ordered(1)[2]
    assert (recorded.beam, recorded.sequence, confirming.beam, confirming.sequence) == \
        (0, head, 1, head + 1)
    after = stream.ordered(ROUNDS_AFTER_HEAD)
    jump = [recorded, confirming] + after
    results = Model(config, plan=plan, epoch=epoch).run([words(packet)
                                                         for packet in history + jump])
    expected = expected_items(results.row_beats)
    head_items = [item for item in expected if item["header"]["grain"] == head]
    dut._log.info("model: %d items, %d of them of grain %d, prime start %s", len(expected),
                  len(head_items), head, sorted({item["header"]["prime_start"]
                                                 for item in head_items}))
    assert head_items, f"the model has no item of grain {head}, so the case tests nothing"

    # Record the writes to the level-0 tail beats of grain s + 1 of each beam
    stride = beam_stride(plan)
    tail_beats = {}
    for beam in range(2):
        for row in range(0, DELAY, TAIL_ENTRIES):
            address = DATA_BASE + beam * stride + BEAT_BYTES * level0_tail_beat(head, row)
            tail_beats[address] = (beam, row)
    writes = {key: [] for key in tail_beats.values()}
    write_beat = bench.memory.write_beat

    def record(address, data):
        if address in tail_beats:
            writes[tail_beats[address]].append((bench.clock.cycle, data))
        write_beat(address, data)
    bench.memory.write_beat = record

    # Search rounds 0 and 1, go idle, then jump
    await send(bench, history, "rounds 0 and 1")
    await wait_applied(bench)
    await settle(bench, monitor)
    jump_cycle = bench.clock.cycle
    await send(bench, jump, "the jump packets and the rounds after them")
    await settle(bench, monitor)

    # Check the prime starts and the items of the new head
    problems = []
    states = await beam_states(bench, range(2))
    starts = [start for _, start in states]
    if starts != [head] * 2:
        problems.append(f"BEAM_PRIME_START {starts}, expected {head}, the first grain of the "
                        f"new head")
    seen = [item for item in monitor.items if item["header"]["grain"] == head]
    if len(seen) != len(head_items):
        problems.append(f"{len(seen)} items of grain {head} on the row stream, model "
                        f"{len(head_items)}")
    for item in seen:
        header = item["header"]
        filled = [row["row"] for row in item["rows"] if any(row["sample"]) or row["count"]]
        if filled:
            problems.append(f"beam {header['beam']} level {header['level']} grain {head} "
                            f"(prime start {header['prime_start']}): rows {filled[:8]} of "
                            f"{len(filled)} not value 0 and count 0")

    # Check the tail entries that the new head's level-0 items wrote
    for beam in range(2):
        filled = []
        for first in range(0, DELAY, TAIL_ENTRIES):
            late = [data for cycle, data in writes[(beam, first)] if cycle >= jump_cycle]
            if not late:
                problems.append(f"beam {beam}: no write of the level-0 tail beat of grain "
                                f"{head} that holds row {first}")
                continue
            for row in range(first, min(first + TAIL_ENTRIES, DELAY)):
                entry = late[-1] >> TAIL_ENTRY_BITS * (row - first)
                samples = [entry >> 16 * sample & 0xFFFF for sample in range(TAIL_SAMPLES)]
                count = entry >> 16 * TAIL_SAMPLES & COUNT_MASK
                if any(samples) or count:
                    filled.append((row, samples, count))
        dut._log.info("beam %d: %d level-0 tail entries of grain %d not value 0 and count 0",
                      beam, len(filled), head)
        if filled:
            row, samples, count = filled[0]
            problems.append(f"beam {beam}: level-0 tail entries of rows "
                            f"{[entry[0] for entry in filled][:8]} of grain {head} not value 0 "
                            f"and count 0, row {row} holds samples {samples} and count {count}")
    problems += compare_rows(expected, monitor.items, {0, 1}, dut._log)
    entries, overflow = await read_log(bench)
    problems += memory_errors(entries, overflow)
    finish(dut._log, problems)


async def commit_in_jump_release_from(dut, new_sequence):
    """A commit applied inside the release of a confirmed jump, with the new geometry of four
    beams sent from round new_sequence."""
    seed = 83
    old = run_config(2, CHANNELS, DELAY, seed)
    new = run_config(4, CHANNELS, DELAY, seed)
    plan = compute_plan(old.channels, old.delay, old.top_frequency, old.bottom_frequency)
    bench, monitor = start_bench(dut, seed, power_up=True)
    await reset(bench, monitor)
    await bring_up(bench, old, plan, frame_grains=FRAME_GRAINS)

    # Search one frame, then turn the beams off
    stream = PacketStream(beams=2, channels=CHANNELS, span=old.span, seed=seed)
    await send(bench, stream.ordered(SEARCH_ROUNDS), "the searched rounds")
    await wait_applied(bench)
    await write_enables(bench, ())
    await commit(bench)
    await send(bench, stream.ordered(OFF_ROUNDS), "rounds with the beams turned off")
    await wait_applied(bench)
    await settle(bench, monitor)

    # Change the geometry with every beam off
    await bench.registers.write("MODE", register_values(new)["MODE"])
    await commit(bench)
    stream.next_sequence = CHANGE_SEQUENCE
    await send(bench, stream.ordered(1), "round 20 in the old geometry")
    status = await wait_applied(bench)
    dut._log.info("geometry of four beams applied, epoch %d", epoch_of(bench, status))
    await set_regions(bench, plan, new.beams)

    # Enable the four beams and send the new geometry from the new round
    await write_enables(bench, range(new.beams))
    await commit(bench)
    epoch = (epoch_of(bench, status) + 1) % 4
    fresh = PacketStream(beams=4, channels=CHANNELS, span=new.span, seed=seed + 1,
                         first_sequence=new_sequence)
    after = fresh.ordered(NEW_ROUNDS)
    await send(bench, after, "the new geometry")
    await settle(bench, monitor)
    status = await bench.registers.read("STATUS")
    dut._log.info("STATUS 0x%08x after the jump", status)

    # Model the beams primed at the new round in the new geometry
    results = Model(new, plan=plan, prime_start=new_sequence, epoch=epoch).run(
        [words(packet) for packet in after])
    expected = expected_items(results.row_beats)
    jumps = [event for event in results.events if event.kind == "ErrSeqJump"]
    dut._log.info("model: %d items from grain %d, jump events %s", len(expected), new_sequence,
                  jumps)
    assert jumps and jumps[-1].detail == 1, "the model confirms no jump, so the case tests nothing"

    # Check the commit, the beam states, the log and the items after the jump
    problems = []
    if status >> bench.registers.const("StatusCommitPendingBit") & 1:
        problems.append("the enabling commit is still pending after the release")
    elif epoch_of(bench, status) != epoch:
        problems.append(f"STATUS.EPOCH {epoch_of(bench, status)}, expected {epoch}")
    states = await beam_states(bench, range(new.beams))
    if quarantined(states):
        problems.append(f"beams {quarantined(states)} quarantined after the jump")
    starts = [start for _, start in states]
    if starts != [new_sequence] * new.beams:
        problems.append(f"BEAM_PRIME_START {starts}, expected {new_sequence}, the first grain "
                        f"of the new head, for the beams that the release's commit enabled")
    entries, overflow = await read_log(bench)
    problems = memory_errors(entries, overflow) + problems
    items = [item for item in monitor.items if item["header"]["grain"] >= new_sequence]
    problems += compare_rows(expected, items, set(range(new.beams)), dut._log)
    finish(dut._log, problems)


@cocotb.test()
async def commit_in_jump_release(dut):
    """With FRAME_GRAINS 4 two beams search rounds 0 to 3 and a commit turns them off from
    round 4. A commit sets four beams, every beam still off, and applies at the release of
    round 16 that the first packet of round 20 causes. A commit then enables the four beams and
    stays pending, and the new geometry is sent from round 32, which confirms a jump. The
    release of rounds 20 and 21 applies the enabling commit, so every beam is searching when
    the jump is taken and re-enters PRIME at grain 32. Unwritten memory reads as power-up words,
    so no read of history before grain 32 may raise an event."""
    await commit_in_jump_release_from(dut, NEW_SEQUENCE)


@cocotb.test()
async def commit_in_jump_release_near(dut):
    """The case above with the new geometry sent from round 28, so the release of the jump is
    shorter and every beam re-enters PRIME at grain 28."""
    await commit_in_jump_release_from(dut, NEAR_SEQUENCE)


def hit_sets(results):
    """{(beam, level, grain): (row, sample) pairs} of the model's hits, grains modulo 2^32."""
    return {(header.beam, header.level, header.grain % GRAIN_SPACE):
            {(hit.row, hit.sample) for hit in hits}
            for header, hits in results.hits if not header.flush}


def strict_hit_sets(results, threshold):
    """The model's hits whose S/N lies outside the contract band around the threshold, which
    the block must report."""
    return {(header.beam, header.level, header.grain % GRAIN_SPACE):
            {(hit.row, hit.sample) for hit in hits if not near_threshold(hit.value, threshold)}
            for header, hits in results.hits if not header.flush}


def compare_hits(items, strict, loose, log):
    """Every strict hit of the model is reported, and every reported hit is a loose one."""
    problems = []
    seen = {}
    for item in items:
        header = item["header"]
        seen[(header["beam"], header["level"], header["grain"])] = \
            {(row, sample) for row, sample, _, _, _ in item["hits"]}
    for key in sorted(strict, key=str):
        got = seen.get(key)
        if got is None:
            problems.append(f"no hit item for beam, level, grain {key}")
            continue
        if strict[key] - got:
            problems.append(f"item {key}: model hits {sorted(strict[key] - got)[:4]} missing")
        if got - loose.get(key, set()):
            problems.append(f"item {key}: hits {sorted(got - loose.get(key, set()))[:4]} that "
                            f"the model does not report")
    log.info("hits of %d items compared with the model, %d hits reported, %d problems",
             len(strict), sum(len(hits) for hits in seen.values()), len(problems))
    return problems


async def enter_at(bench, monitor, ring, config, plan, preamble, frame_grains=None):
    """Write the run's registers with every beam off, then move the window's head with one
    round sent with the beams off, so that the run's first round can start the search."""
    await ring.configure()
    bench.memory.add_client("ring", RING_BASE, RING_BASE + RING_SLOTS * DESCRIPTOR_BYTES)
    await load_plan(bench, plan, config.plan_bank)
    for name, value in register_values(config).items():
        if not name.startswith("BEAM_ENABLE"):
            await bench.registers.write(name, value)
    if frame_grains is not None:
        await bench.registers.write("FRAME_GRAINS", frame_grains)
    await write_enables(bench, ())
    await set_regions(bench, plan, config.beams)
    await send(bench, preamble, "one round with the beams off")
    await settle(bench, monitor)
    await read_log(bench)


async def search_run(bench, monitor, ring, config, run):
    """Enable the beams at the run's first round, send the run, wait until no item is in
    flight and read the ring to its end. Returns the run's epoch."""
    await write_enables(bench, config.enabled)
    await commit(bench)
    ring.start()
    sender = cocotb.start_soon(bench.axis.send(run))
    status = await wait_applied(bench, sender)
    assert await sender, "reset cut the run short"
    bench.log.info("sequence %d to %d sent at cycle %d", run[0].sequence % SEQUENCE_SPACE,
                   run[-1].sequence % SEQUENCE_SPACE, bench.clock.cycle)
    await settle(bench, monitor)
    ring.running = False
    await ring.drain()
    return epoch_of(bench, status)


@cocotb.test()
async def sequence_wrap(dut):
    """One beam searches from sequence 2^32 - 16 on, in order, across the wrap of the 32-bit
    sequence number to sequence 7. The packet after 2^32 - 1 is the next one in the global
    order, so there is no jump, gap or lost item, and the rows and hits across the wrap equal
    the model's."""
    seed = 84
    config = search_config(1, CHANNELS, DELAY, seed, cand_threshold=HIT_THRESHOLD)
    plan = compute_plan(config.channels, config.delay, config.top_frequency,
                        config.bottom_frequency)
    bench, monitor = start_bench(dut, seed)
    hits = HitStreamMonitor(dut, bench.clock, bench.watchdog)
    ring = HostRingReader(bench.registers, bench.memory, bench.clock, RING_BASE, RING_SLOTS,
                          watchdog=bench.watchdog)
    hits.start()
    await reset(bench, monitor)

    # Write the run's registers with the beam off, and move the window's head with one round
    stream = PacketStream(beams=1, channels=CHANNELS, span=config.span, seed=seed,
                          first_sequence=WRAP_FIRST - 1)
    preamble = stream.ordered(1)
    run = stream.ordered(WRAP_ROUNDS)
    await enter_at(bench, monitor, ring, config, plan, preamble)
    baseline = {name: await read_counter(bench, 0, name)
                for name in ("CountFlaggedGap", "CountHeaderFail", "CountReceived")}

    # Enable the beam at the run's first round and send across the wrap
    epoch = await search_run(bench, monitor, ring, config, run)

    # Model the same packets, with the beam primed at the run's first grain
    packets = [words(packet) for packet in preamble + run]
    results = Model(config, plan=plan, prime_start=WRAP_FIRST, epoch=epoch).run(packets)
    loose = Model(config, plan=plan, prime_start=WRAP_FIRST, epoch=epoch,
                  inclusive_threshold=True).run(packets)
    expected = wrapped(expected_items(results.row_beats))
    events = [event for event in results.events if event.grain >= WRAP_FIRST]
    strict = strict_hit_sets(results, config.cand_threshold)
    across = sum(len(found) for key, found in strict.items() if key[2] < WRAP_FIRST)
    dut._log.info("model: %d items, %d certain hits after the wrap, events from the run's "
                  "first grain %s", len(expected), across, events)
    assert not events and across, "the model has events or no hit after the wrap"

    # Check the counters, the beam, the log, the rows and the hits
    entries, overflow = await read_log(bench)
    stray = [entry for entry in entries if (entry.kind, entry.unit) not in IGNORED]
    problems = []
    if stray or overflow:
        problems.append(f"log entries {[str(entry) for entry in stray][:4]} and LOG_OVERFLOW "
                        f"{overflow}, expected none")
    for name, before in baseline.items():
        change = await read_counter(bench, 0, name) - before
        wanted = len(run) if name == "CountReceived" else 0
        if change != wanted:
            problems.append(f"{name} grew by {change} over the run, expected {wanted}")
    states = await beam_states(bench, [0])
    if quarantined(states):
        problems.append("beam 0 quarantined")
    if states[0][1] != WRAP_FIRST:
        problems.append(f"BEAM_PRIME_START {states[0][1]}, expected {WRAP_FIRST}")
    problems += compare_rows(expected, monitor.items, {0}, dut._log)
    problems += compare_hits(hits.items, strict, hit_sets(loose), dut._log)
    finish(dut._log, problems)


def pulse_stream(config, first, rounds, pulses, seed):
    """Packet stream of the round before sequence first and the rounds from it, with pulses
    given as (beam, sweep, width, end sample, S/N) and placed by their sample times modulo
    2^35."""
    origin = (first - 1) * config.span
    length = (rounds + 1) * config.span
    placed = [(beam, Pulse(float(sweep), width, (end - origin) % TIME_SPACE, snr))
              for beam, sweep, width, end, snr in pulses]
    power = pulse_power(config, placed, np.random.default_rng(seed), length)
    return PacketStream(beams=config.beams, channels=config.channels, span=config.span,
                        seed=seed, power=power, first_sequence=first - 1,
                        power_sequence=first - 1)


def time_name(time):
    """A sample time as text, counted back from 2^35 in its upper half."""
    return f"2^35 - {TIME_SPACE - time}" if time >= TIME_SPACE // 2 else str(time)


async def trigger_run(dut, seed, segments, pulses, trigger_holdoff=TRIGGER_HOLDOFF,
                      stall_grains=None):
    """One beam searches segments of rounds, each given as (first sequence, rounds), with the
    pulses in its input. A segment that starts past the end of the one before is a forward
    jump, which one beam confirms at once. Returns the model's results and a list of every way
    in which the descriptors, trigger records, candidate and trigger counters, log and rows
    differ from them."""
    config = search_config(1, CHANNELS, DELAY, seed, link_sweep=LINK_SWEEP,
                           link_time=LINK_TIME, trigger_holdoff=trigger_holdoff)
    plan = compute_plan(config.channels, config.delay, config.top_frequency,
                        config.bottom_frequency)
    bench, monitor = start_bench(dut, seed)
    ring = HostRingReader(bench.registers, bench.memory, bench.clock, RING_BASE, RING_SLOTS,
                          watchdog=bench.watchdog)
    await reset(bench, monitor)

    # Build the round before the first segment and every segment with its own noise
    first = segments[0][0]
    streams = [pulse_stream(config, start, rounds, pulses, seed + index)
               for index, (start, rounds) in enumerate(segments)]
    preamble = streams[0].ordered(1)
    run = []
    for stream, (start, rounds) in zip(streams, segments):
        stream.next_sequence = start
        run += stream.ordered(rounds)

    # Move the window's head with the beam off, then search the segments
    await enter_at(bench, monitor, ring, config, plan, preamble, frame_grains=FRAME_GRAINS)
    if stall_grains is not None:
        await bench.registers.write("STALL_GRAINS", stall_grains)
    epoch = await search_run(bench, monitor, ring, config, run)

    # Model the same packets, with the beam primed at the run's first grain
    results = Model(config, plan=plan, prime_start=first, epoch=epoch).run(
        [words(packet) for packet in preamble + run])
    expected = wrapped(expected_items(results.row_beats))
    for record in results.triggers:
        dut._log.info("model trigger: level %d sweep %d sample time %s width %d", record.level,
                      record.sweep, time_name(record.sample_time), record.width)
    for candidate in results.candidates:
        dut._log.info("model candidate: level %d sweep %d sample time %s, box sweep %d to %d "
                      "time %s to %s, %d hits", candidate.level, candidate.sweep,
                      time_name(candidate.sample_time), candidate.sweep_low,
                      candidate.sweep_high, time_name(candidate.time_low),
                      time_name(candidate.time_high), candidate.hits)
    for record in bench.triggers.records:
        dut._log.info("trigger port: sample time %s sweep %d", time_name(record["sample_time"]),
                      record["sweep"])

    # Check the trigger records, descriptors, counters, log and rows
    problems = []
    for check, want, seen in ((check_triggers, results.triggers, bench.triggers.records),
                              (check_descriptors, results.descriptors, ring.descriptors)):
        try:
            check(dut._log, want, seen)
        except AssertionError as error:
            problems.append(str(error))
    counters = {name: await read_counter(bench, 0, name) for name in CANDIDATE_COUNTERS}
    model = {name: results.counters[0][name] for name in CANDIDATE_COUNTERS}
    dut._log.info("beam 0 counters %s, model %s", counters, model)
    if counters != model:
        problems.append(f"beam 0 counters {counters}, model {model}")
    entries, overflow = await read_log(bench)
    if overflow:
        problems.append(f"LOG_OVERFLOW {overflow}, expected 0")
    problems += log_against_model(entries, results, config, first)
    problems += compare_rows(expected, monitor.items, {0}, dut._log)
    return results, problems


@cocotb.test()
async def trigger_holdoff_across_wrap(dut):
    """One beam searches rounds 2^32 - 48 to 95 with TRIGGER_HOLDOFF 30. Two pulses along
    row D/4 of level 0 end at samples 2^35 - 29 and 323, so the second trigger comes 352
    samples after the first, across the wrap of the sample time. The hold-off compares the two
    times modulo 2^35, so both trigger records are sent and nothing is held off."""
    results, problems = await trigger_run(dut, 85, ((HOLDOFF_FIRST, HOLDOFF_ROUNDS),),
                                          HOLDOFF_PULSES)
    times = [record.sample_time for record in results.triggers]
    assert len(times) == 2 and times[0] >= TIME_SPACE // 2 > times[1] and \
        not results.counters[0]["CountTriggerHoldoff"], \
        f"the model's triggers at {[time_name(time) for time in times]} do not straddle the wrap"
    finish(dut._log, problems)


@cocotb.test()
async def search_across_wrap(dut):
    """One beam searches rounds 2^32 - 160 to 127 with eleven pulses at levels 0, 1 and 2
    around the wrap of the sample time. The model's triggers and hold-offs fall on both sides
    of the wrap, one cluster spans it, so that its box's earliest time lies above its latest,
    and two triggers on either side of it lie exactly TRIGGER_HOLDOFF samples apart, so that
    the second is sent. Every descriptor, trigger record and candidate and trigger counter
    equals the model's."""
    results, problems = await trigger_run(dut, 87, ((SEARCH_WRAP_FIRST, SEARCH_WRAP_ROUNDS),),
                                          SEARCH_WRAP_PULSES)
    times = [record.sample_time for record in results.triggers]
    before = sum(1 for time in times if time >= TIME_SPACE // 2)
    spanning = [candidate for candidate in results.candidates
                if candidate.time_low > candidate.time_high]
    edge = [(first, second) for first, second in zip(times, times[1:])
            if first >= TIME_SPACE // 2 > second
            and time_difference(second, first) == TRIGGER_HOLDOFF]
    held = results.counters[0]["CountTriggerHoldoff"]
    dut._log.info("model: %d triggers before the wrap, %d after it, %d held off, %d clusters "
                  "across the wrap, triggers %s exactly the hold-off apart across it", before,
                  len(times) - before, held, len(spanning),
                  [tuple(time_name(time) for time in pair) for pair in edge])
    assert before and len(times) > before and held and spanning and edge, \
        "the model's triggers, hold-offs and clusters do not cover both sides of the wrap"
    finish(dut._log, problems)


def confirmed_jumps(results, segments):
    """First grains of the new heads of the model's confirmed jumps after the first segment's
    start, leaving out the one that the round before it makes after reset."""
    return [event.grain for event in results.events
            if event.kind == "ErrSeqJump" and event.detail == 1 and event.grain > segments[0][0]]


@cocotb.test()
async def trigger_holdoff_lapse_after_jumps(dut):
    """One beam searches rounds 4,096 to 4,155 with TRIGGER_HOLDOFF 30 and STALL_GRAINS 64, then
    rounds 1,073,747,255 to 1,073,747,266 and rounds 2,147,492,861 to 2,147,492,956, two forward
    jumps of about 2^30 sequences. Pulses along row D/4 of level 0 end at samples 33,123 and
    17,179,943,243, so the second trigger comes more than 2^34 samples after the first. The
    search has passed the first hold-off's end long before, so both trigger records are sent
    and nothing is held off."""
    results, problems = await trigger_run(dut, 88, LAPSE_SEGMENTS, LAPSE_PULSES,
                                          stall_grains=JUMP_STALL_GRAINS)
    times = [record.sample_time for record in results.triggers]
    heads = confirmed_jumps(results, LAPSE_SEGMENTS)
    dut._log.info("model: triggers at %s, %d held off, jumps confirmed at grains %s", times,
                  results.counters[0]["CountTriggerHoldoff"], heads)
    assert len(times) == 2 and times[1] - times[0] >= TIME_SPACE // 2 and len(heads) == 2 and \
        not results.counters[0]["CountTriggerHoldoff"], \
        "the model does not send two triggers 2^34 samples apart across two confirmed jumps"
    finish(dut._log, problems)


@cocotb.test()
async def trigger_holdoff_across_short_jump(dut):
    """One beam searches rounds 4,096 to 4,155 with TRIGGER_HOLDOFF 65,535 and STALL_GRAINS 64,
    then rounds 12,257 to 12,388, a forward jump whose new head lies about 600 samples before
    the first trigger's hold-off end. A pulse that ends at sample 98,411 triggers before that
    end and is held off, although the beam primed again at the jump, and a pulse that ends at
    98,698 triggers after the end and is sent."""
    results, problems = await trigger_run(dut, 89, SHORT_JUMP_SEGMENTS, SHORT_JUMP_PULSES,
                                          trigger_holdoff=SHORT_JUMP_HOLDOFF,
                                          stall_grains=JUMP_STALL_GRAINS)
    times = [record.sample_time for record in results.triggers]
    heads = confirmed_jumps(results, SHORT_JUMP_SEGMENTS)
    end = times[0] + SHORT_JUMP_HOLDOFF if times else None
    dut._log.info("model: triggers at %s, hold-off end %s, %d held off, jump confirmed at "
                  "grains %s", times, end, results.counters[0]["CountTriggerHoldoff"], heads)
    assert len(times) == 2 and results.counters[0]["CountTriggerHoldoff"] == 1 and \
        len(heads) == 1 and GRAIN_SAMPLES * heads[0] < end <= times[1], \
        "the model does not hold off one trigger after a jump short of the end and send the next"
    finish(dut._log, problems)


@cocotb.test()
async def trigger_holdoff_lapse_after_wrap(dut):
    """One beam searches rounds 4,096 to 4,155 with TRIGGER_HOLDOFF 30 and STALL_GRAINS 64, then
    12 rounds from each of 2^30 + 4,096, 2^31 + 4,096 and 3 x 2^30 + 4,096, and 96 rounds from
    4,097, four forward jumps that take the sample time once around its wrap. Pulses along row
    D/4 of level 0 end at samples 33,123 and, a wrap later, 33,131, so the second trigger lies a
    few samples before the first trigger's hold-off end modulo 2^35. The search passed that end
    by about 2^33 samples at the first jump, so the end no longer counts and both trigger
    records are sent."""
    results, problems = await trigger_run(dut, 90, WRAP_LAPSE_SEGMENTS, WRAP_LAPSE_PULSES,
                                          stall_grains=JUMP_STALL_GRAINS)
    times = [record.sample_time for record in results.triggers]
    heads = confirmed_jumps(results, WRAP_LAPSE_SEGMENTS)
    dut._log.info("model: triggers at %s, %d held off, jumps confirmed at grains %s", times,
                  results.counters[0]["CountTriggerHoldoff"], heads)
    assert len(times) == 2 and \
        1 <= time_difference(times[0] + TRIGGER_HOLDOFF, times[1]) <= TRIGGER_HOLDOFF and \
        len(heads) == 4 and not results.counters[0]["CountTriggerHoldoff"], \
        "the model does not send a second trigger inside the first one's end a wrap later"
    finish(dut._log, problems)

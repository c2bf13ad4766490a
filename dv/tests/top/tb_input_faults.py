"""Input faults at the top level"""

from collections import Counter

import cocotb

from nspmodel import Model
from nspmodel.config import GRAIN_SAMPLES, GROUP_CHANNELS, Config
from nspmodel.errlog import LOG_SPAN_MAX, LogEvent, coalesce, ingest_events
from nspmodel.faults import SpanReport, react
from nsptb.bench import Bench
from nsptb.clocking import value_of
from nsptb.bringup import (RESET_CHANNELS, RESET_SPAN, bring_up, epoch_of, frame_packet,
                           wait_applied)
from nsptb.counters import read_counters
from nsptb.invariants import check_count_bound, check_tracks, close_log, drain_log
from nsptb.monitors import RowStreamMonitor
from nsptb.packets import PacketStream
from tb_datapath import ItemChecker, expected_items, run_config

CHANNELS = 64
DELAY = 64
ROUNDS = 7
CLOSE_ROUNDS = 2
CLOSE_SCAN_CYCLES = 1200
EPOCH_BUSY_LSB = 12
EPOCH_BUSY_MASK = 0xF
DEEP_ROUNDS = 36
DEEP_SEQUENCE = 2
JUMP_SEQUENCE = 3
JUMP_ROUNDS = 10
FLUSH_TIMEOUT = 3000
SETTLE_POLL = 2000
SETTLE_LIMIT = 60_000
CYCLE_LIMIT = 400_000
DEEP_CYCLE_LIMIT = 2_000_000
INGEST_COUNTERS = ("CountReceived", "CountFlaggedGap", "CountFlaggedReject", "CountFlaggedShort",
                   "CountFlaggedOff", "CountFlaggedQuar", "CountDuplicate", "CountLate",
                   "CountCrcFail", "CountHeaderFail", "CountDroppedOff")
FLAGGED = ("CountFlaggedShort", "CountFlaggedOff", "CountFlaggedQuar")
QUARANTINE_STATE = 3
STALL_GRAINS = 4
RESET_STALL_GRAINS = 8
RESET_QUAR_GRAINS = 64
LOG_QUEUE_ENTRIES = 64
LOG_OVERFLOW_IRQ = 1
IRQ_LAG = 4


def find(packets, beam, group, sequence):
    """Position of the packet with this beam, channel group and sequence number."""
    for position, packet in enumerate(packets):
        if (packet.beam, packet.first_channel // GROUP_CHANNELS, packet.sequence) == \
                (beam, group, sequence) and not packet.faults:
            return position
    raise KeyError((beam, group, sequence))


def move(packets, position, distance):
    """Move one packet `distance` places later in the arrival order."""
    packet = packets.pop(position)
    packets.insert(min(len(packets), position + distance), packet)


# Faults, each applied to the clean packets of beam 1 in global order
def lose_packets(stream, packets):
    """Lose one packet of the top channel group and one of the other group."""
    lost = {find(packets, 1, 0, 2), find(packets, 1, 1, 4)}
    return stream.lose(packets, indices=lost)


def duplicate_packets(stream, packets):
    """Send one copy while the original waits in the window and one after it left."""
    held = find(packets, 1, 0, 2)
    move(packets, held, 2)
    early = find(packets, 1, 1, 2)
    packets.insert(early + 1, stream._copy(packets[early], "duplicate"))
    released = find(packets, 1, 1, 4)
    packets.insert(released + 9, stream._copy(packets[released], "duplicate"))
    return packets


def delay_packets(stream, packets):
    """Send one packet of each group after the window has passed its slot."""
    return stream.delay(packets, [find(packets, 1, 0, 1), find(packets, 1, 1, 2)], distance=17)


def corrupt_packets(stream, packets):
    """Flip a CRC bit in two packets."""
    stream.corrupt_crc(packets[find(packets, 1, 1, 2)], bit=5)
    stream.corrupt_crc(packets[find(packets, 1, 0, 4)], bit=30)
    return packets


def break_headers(stream, packets):
    """Send a wrong format code, a beam out of range and a sample count one below the payload,
    each with a good CRC."""
    stream.bad_header(packets[find(packets, 1, 0, 2)], "format")
    stream.bad_header(packets[find(packets, 1, 1, 3)], "beam")
    packet = packets[find(packets, 1, 0, 4)]
    packet.count -= 1
    packet.faults.append("length")
    return packets


def stall_beam(first, last):
    """Send nothing of beam 1 for sequences first to last."""
    def apply(stream, packets):
        silent = {position for position, packet in enumerate(packets)
                  if packet.beam == 1 and first <= packet.sequence <= last}
        return stream.lose(packets, indices=silent)
    return apply


def repeat_packets(copies):
    """Send every packet `copies` more times right after itself."""
    def apply(stream, packets):
        repeated = []
        for packet in packets:
            repeated.append(packet)
            repeated += [stream._copy(packet, "duplicate") for _ in range(copies)]
        return repeated
    return apply


def no_fault(stream, packets):
    """Send the clean packets as they are."""
    return packets


def lose_deep_packet(stream, packets):
    """Lose one packet of the top channel group early enough that the deepest level-2 row
    reads it before the run ends."""
    return stream.lose(packets, indices={find(packets, 1, 0, DEEP_SEQUENCE)})


def jump_packet(stream, packets):
    """Send one packet of beam 1 with its sequence number JUMP_ROUNDS rounds ahead, as a
    packetizer that skips would. No other beam confirms the jump, so ingest rejects the packet
    and only its own tile becomes a gap."""
    packet = packets[find(packets, 1, 0, JUMP_SEQUENCE)]
    packet.sequence += JUMP_ROUNDS
    packet.faults.append("header_jump")
    return packets


FAULTS = {
    "clean": no_fault,
    "packet_loss": lose_packets,
    "duplicates": duplicate_packets,
    "late_packets": delay_packets,
    "crc_errors": corrupt_packets,
    "bad_headers": break_headers,
    "stalled_beam": stall_beam(2, 3),
    "stall_quarantine": stall_beam(1, 5),
    "deep_track_loss": lose_deep_packet,
    "sequence_jump": jump_packet,
    "duplicate_burst": repeat_packets(2),
}

# Beams whose counters a fault changes; a header with a beam out of range is counted on beam 0
COUNTED_ON = {"bad_headers": {0, 1}, "duplicate_burst": {0, 1}}


class Run:
    """One faulted run: its packets, the model of the faulted and of the clean run.

    Every run sends CLOSE_ROUNDS further clean rounds, so that it ends at least three rounds
    after its last fault. nsp_cluster's retired grain then passes every error entry by two,
    and the log holds all of them when the test reads it."""

    def __init__(self, name, seed, rounds=ROUNDS, stall_grains=RESET_STALL_GRAINS):
        self.name = name
        self.rounds = rounds + CLOSE_ROUNDS
        self.config = run_config(2, CHANNELS, DELAY, seed)
        stream = PacketStream(beams=self.config.beams, channels=CHANNELS, span=self.config.span,
                              seed=seed)
        clean = stream.ordered(self.rounds)
        self.clean_packets = len(clean)
        self.clean_results = Model(self.config).run([words(packet) for packet in clean])

        # Apply the fault, which changes some packets in place
        self.stream = stream
        self.packets = FAULTS[name](stream, list(clean))
        self.faults = Counter(fault for packet in clean for fault in packet.faults)
        self.faults.update(fault for packet in self.packets for fault in packet.faults
                           if fault == "duplicate")

        # Model the beam states that the faulted spans cause, then the faulted run in them
        searching = Model(self.config).run([words(packet) for packet in self.packets])
        self.reactions = react(self.config, span_reports(searching.tiles), stall_grains,
                               RESET_QUAR_GRAINS)
        self.faulted_model = Model(self.config, state_changes=self.reactions.changes)
        self.faulted = self.faulted_model.run([words(packet) for packet in self.packets])
        self.touched = {1}
        self.counted = self.touched | COUNTED_ON.get(name, set())

    def log_entries(self, span_max=LOG_SPAN_MAX):
        """The model's log entries of the run: ingest's events and the stalls."""
        events = ingest_events(self.faulted.events, self.config.grains_per_span)
        events += [LogEvent("ErrStall", "UnitCtrl", beam, first, span, grains)
                   for beam, first, span, grains in self.reactions.events]
        return coalesce(events, span_max)

    def expected(self, beam):
        """Ingest counters of one beam in the faulted run."""
        return {name: self.faulted.counters[beam][name] for name in INGEST_COUNTERS}

    def tiles(self, beam):
        """Tiles of one beam released once the flush timer has run."""
        return sum(1 for tile in self.faulted.tiles if tile.beam == beam)

    def delivered(self):
        """Channel-samples of good packets per beam, from the testbench's own bookkeeping."""
        samples = Counter()
        for beam, _, _ in self.stream.delivered(self.packets):
            samples[beam] += 1
        return samples


def words(packet):
    return [word for word, _ in packet.beats()]


def span_reports(tiles):
    """What ingest reports for each span of a run in which every beam searches: every tile
    missing, or every tile arrived."""
    present = {}
    for tile in tiles:
        present.setdefault((tile.sequence, tile.beam), []).append(bool(tile.present.any()))
    return [SpanReport(beam, sequence, not any(arrived), all(arrived))
            for (sequence, beam), arrived in sorted(present.items())]


def released_tiles(run, counters):
    tile = GROUP_CHANNELS * run.config.span
    return [values["CountReceived"] + (values["CountFlaggedGap"]
                                       + values["CountFlaggedReject"]) // tile
            for values in counters.values()]


def difference(counters, baseline):
    return {beam: {name: values[name] - baseline[beam][name] for name in values}
            for beam, values in counters.items()}


async def settled_counters(bench, run, baseline, tiles):
    """Read the counters until each beam has released `tiles[beam]` tiles since the baseline
    and nothing changes between two reads, or until the wait limit, and return the
    difference to the baseline."""
    previous = None
    start = bench.clock.cycle
    while True:
        readings = await read_counters(bench.registers, INGEST_COUNTERS, range(run.config.beams))
        counters = difference(readings, baseline)
        released = released_tiles(run, counters)
        if counters == previous and all(done >= want for done, want in zip(released, tiles)):
            break
        if bench.clock.cycle - start > SETTLE_LIMIT:
            bench.log.info("counters still short of %s tiles or changing after %d cycles: %s "
                           "tiles", tiles, SETTLE_LIMIT, released)
            break
        previous = counters
        bench.watchdog.progress("counter poll")
        await bench.clock.cycles(SETTLE_POLL)
    bench.log.info("counters read at cycle %d, released tiles per beam %s", bench.clock.cycle,
                   released)
    return counters


async def read_log(bench):
    """Pop every entry of the error log as (kind, unit, beam, detail, first grain)."""
    registers = bench.registers
    entries = []
    while await registers.read("LOG_LEVEL"):
        first = await registers.read("LOG_WORD0")
        grain = await registers.read("LOG_WORD1")
        last = await registers.read("LOG_WORD3")
        entries.append((first & 0x1F, first >> 8 & 0xF, first >> 16, last & 0xFFFF, grain))
        await registers.write("LOG_POP", 0)
    return entries, await registers.read("LOG_OVERFLOW")


def check_accounting(run, counters, log):
    """Every channel-sample of a released tile is passed on or flagged with one cause."""
    problems = []
    tile = GROUP_CHANNELS * run.config.span
    delivered = run.delivered()
    for beam, values in counters.items():
        log.info("beam %d counters %s", beam, {name[5:]: value for name, value in values.items()
                                                if value})
        received = values["CountReceived"]
        released = tile * received + values["CountFlaggedGap"] + values["CountFlaggedReject"]
        if released != tile * run.tiles(beam):
            problems.append(f"beam {beam}: {released} channel-samples received or flagged, "
                            f"{tile * run.tiles(beam)} released in {run.tiles(beam)} tiles")
        passed = tile * received - sum(values[name] for name in FLAGGED)
        if passed != delivered[beam]:
            problems.append(f"beam {beam}: {passed} channel-samples passed on by the counters, "
                            f"{delivered[beam]} sent in good packets")
        log.info("beam %d: %d tiles, %d received, %d gap, %d reject, %d passed on", beam,
                 run.tiles(beam), received, values["CountFlaggedGap"], values["CountFlaggedReject"],
                 passed)
    return problems


def check_counters(run, counters, log):
    """Counters equal the model of the faulted run, and untouched beams those of a clean run."""
    problems = []
    for beam, values in counters.items():
        faulted = run.expected(beam)
        clean = {name: run.clean_results.counters[beam][name] for name in INGEST_COUNTERS}
        differences = {name[5:]: (values[name], faulted[name]) for name in INGEST_COUNTERS
                       if values[name] != faulted[name]}
        if differences:
            problems.append(f"beam {beam} counters (design, model): {differences}")
        elif beam not in run.counted and values != clean:
            problems.append(f"untouched beam {beam} counters differ from a clean run")
        else:
            log.info("beam %d counters match the model%s", beam,
                     "" if beam in run.counted else " and a clean run")
    return problems


def items_of(beats, epoch):
    """Group the model's row beats into items that carry the epoch of the run's commit."""
    items = expected_items(beats)
    for item in items:
        item["header"]["epoch"] = epoch
    return items


def check_untouched_rows(run):
    """In the model, beams the fault does not touch keep the items of a clean run."""
    faulted = [item for item in items_of(run.faulted.row_beats, 0)
               if item["header"]["beam"] not in run.touched]
    clean = [item for item in items_of(run.clean_results.row_beats, 0)
             if item["header"]["beam"] not in run.touched]
    assert faulted == clean, "the model changes the items of an untouched beam"
    return len(clean)


def check_log(run, entries, overflow, log):
    """The log holds exactly the model's entries, each key's entries in grain order."""
    problems = []
    if overflow:
        problems.append(f"LOG_OVERFLOW is {overflow}")
    expected = run.log_entries()
    for entry in expected:
        log.info("model log entry: %s", entry)
    seen = [(entry.kind, entry.unit, entry.beam, entry.first, entry.last, entry.count,
             entry.detail) for entry in entries]
    wanted = [(entry.kind, entry.unit, entry.beam, entry.first, entry.last, entry.count,
               entry.detail) for entry in expected]
    missing = Counter(wanted) - Counter(seen)
    extra = Counter(seen) - Counter(wanted)
    for fields in sorted(missing, key=str):
        problems.append(f"model entry not in the log: {fields}")
    for fields in sorted(extra, key=str):
        problems.append(f"log entry not in the model: {fields}")
    by_key = {}
    for fields in seen:
        by_key.setdefault(fields[:3], []).append(fields[3])
    for key, firsts in by_key.items():
        if firsts != sorted(firsts):
            problems.append(f"entries of {key} out of grain order: first grains {firsts}")
    log.info("error log: %d entries, model %d, %d problems", len(entries), len(expected),
             len(problems))
    return problems


async def closed_log(bench, close=False):
    """Wait until no item is in flight, so that the retired grain has reached the run's last
    grain, and for the closing scan to push every entry it closed, then drain the log. With
    close set, LOG_CLOSE first pushes the entries whose grains lie past the run's end."""
    start = bench.clock.cycle
    while (await bench.registers.read("STATUS")) >> EPOCH_BUSY_LSB & EPOCH_BUSY_MASK:
        assert bench.clock.cycle - start < SETTLE_LIMIT, \
            f"STATUS.EPOCH_BUSY still set {SETTLE_LIMIT} cycles after the counters settled"
        bench.watchdog.progress("items in flight")
        await bench.clock.cycles(SETTLE_POLL)
    await bench.clock.cycles(CLOSE_SCAN_CYCLES)
    bench.log.info("no item in flight at cycle %d, reading the log", bench.clock.cycle)
    if close:
        await close_log(bench)
    return await drain_log(bench)


async def start(dut, run, seed, registers=(), cycle_limit=CYCLE_LIMIT):
    """Reset, bring the block up in the run's geometry and return the bench, the row monitor,
    the epoch of the run's items and the counters and log entries that the bring-up left."""
    bench = Bench(dut, seed=seed, cycle_limit=cycle_limit)
    monitor = RowStreamMonitor(dut, bench.clock, bench.watchdog)
    bench.start()
    monitor.start()
    await bench.reset()
    await bench.wait_init()
    await bench.registers.write("FLUSH_TIMEOUT", FLUSH_TIMEOUT)
    for name, value in registers:
        await bench.registers.write(name, value)
    epoch = await bring_up(bench, run.config, run.faulted_model.plan)
    zero = {beam: dict.fromkeys(INGEST_COUNTERS, 0) for beam in range(run.config.beams)}
    readings = await read_counters(bench.registers, INGEST_COUNTERS, range(run.config.beams))
    baseline = difference(readings, zero)
    entries, overflow = await read_log(bench)
    for beam, values in baseline.items():
        dut._log.info("bring-up counters of beam %d: %s", beam,
                      {name[5:]: value for name, value in values.items() if value})
    dut._log.info("bring-up log: %s, overflow %d", entries, overflow)
    return bench, monitor, epoch, baseline, entries


async def send(bench, run, epoch):
    """Send every packet of the run, check that the enabling commit applies on its first
    round, and return when the last packet is taken."""
    bench.log.info("%s: sending %d packets (%d in the clean run), faults %s", run.name,
                   len(run.packets), run.clean_packets, dict(run.faults))
    sender = cocotb.start_soon(bench.axis.send(run.packets, run.stream))
    status = await wait_applied(bench, sender)
    assert epoch_of(bench, status) == epoch, \
        f"STATUS.EPOCH {epoch_of(bench, status)} after the enabling commit, expected {epoch}"
    prime_starts = []
    for beam in range(run.config.beams):
        await bench.registers.write("BEAM_SELECT", beam)
        prime_starts.append(await bench.registers.read("BEAM_PRIME_START"))
    assert prime_starts == [0] * run.config.beams, \
        f"BEAM_PRIME_START {prime_starts}, expected grain 0, the run's first frame boundary"
    assert await sender, "reset cut the packet input short"
    bench.log.info("all packets sent at cycle %d", bench.clock.cycle)


async def fault_case(dut, name, seed=21, rounds=ROUNDS, cycle_limit=CYCLE_LIMIT,
                     counters=True, tracks=False, close=False):
    """Send a faulted stream, compare every far-to-boxcar item with the model, then check
    the ingest counters, the accounting and the log. With tracks set, every row grain of every
    level is also checked against its track sum, and no count of a faulted beam may fall below
    the valid samples that its window reads, so that the loss cannot raise an S/N."""
    run = Run(name, seed, rounds)
    untouched = check_untouched_rows(run)
    bench, monitor, epoch, baseline, _ = await start(dut, run, seed, cycle_limit=cycle_limit)
    expected = items_of(run.faulted.row_beats, epoch)
    dut._log.info("model: %d items, %d of them of untouched beams as in a clean run",
                  len(expected), untouched)
    checker = ItemChecker(expected, monitor, dut._log)
    await send(bench, run, epoch)
    await bench.watchdog.wait_for(checker.update, "every expected item or a mismatch")
    problems = [f"row stream: {line}" for line in checker.mismatches[:1]]
    if not problems:
        dut._log.info("%d items match the model", checker.items)
    if tracks:
        for beam in range(run.config.beams):
            for level in range(3):
                problems += check_tracks(run.faulted_model.plan, run.faulted.cleaned,
                                         monitor.items, beam, level, dut._log)
        for beam in sorted(run.touched):
            for level in range(3):
                problems += check_count_bound(run.faulted_model.plan, run.faulted.cleaned,
                                              monitor.items, beam, level,
                                              range(run.config.delay), dut._log)

    # Check the counters and the log once the flush timer has released every tile
    if counters:
        tiles = [run.tiles(beam) for beam in range(run.config.beams)]
        values = await settled_counters(bench, run, baseline, tiles)
        problems += check_accounting(run, values, dut._log)
        problems += check_counters(run, values, dut._log)
        entries, overflow = await closed_log(bench, close)
        problems += check_log(run, entries, overflow, dut._log)
    for problem in problems:
        dut._log.error("%s", problem)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


def deepest_row_differs(run):
    """Grains at which the samples of beam 1's deepest level-2 row differ between the faulted
    and the clean model. The samples show where the lost packet enters the track, while the
    count can keep the neighbouring grain's value."""
    def deepest(results):
        samples = {}
        for item in items_of(results.row_beats, 0):
            header = item["header"]
            if (header["beam"], header["level"]) == (1, 2) and item["rows"]:
                samples[header["grain"]] = list(item["rows"][-1]["sample"])
        return samples

    faulted, clean = deepest(run.faulted), deepest(run.clean_results)
    return sorted(grain for grain in clean if faulted.get(grain) != clean[grain])


@cocotb.test()
async def startup(dut):
    """The bring-up's frame packet is counted on beam 0 as the model of an OFF beam in the
    reset geometry says, and logs nothing."""
    run = Run("clean", 21)
    _, _, _, counters, entries = await start(dut, run, 21)
    reset_geometry = Config(beams=1, channels=RESET_CHANNELS, delay=DELAY, span=RESET_SPAN)
    model = Model(reset_geometry, state_changes={0: {0: "off"}})
    frame = model.run([words(frame_packet())], input_stopped=False)
    expected = {beam: {name: frame.counters[beam][name] if beam == 0 else 0
                       for name in INGEST_COUNTERS} for beam in range(run.config.beams)}
    dut._log.info("frame packet model counters %s", expected[0])
    assert counters == expected, f"bring-up counters {counters}, model {expected}"
    assert not entries, f"bring-up log entries {entries}, model none"


@cocotb.test()
async def clean(dut):
    await fault_case(dut, "clean")


@cocotb.test()
async def packet_loss(dut):
    await fault_case(dut, "packet_loss")


@cocotb.test()
async def duplicates(dut):
    await fault_case(dut, "duplicates")


@cocotb.test()
async def late_packets(dut):
    await fault_case(dut, "late_packets")


@cocotb.test()
async def crc_errors(dut):
    await fault_case(dut, "crc_errors")


@cocotb.test()
async def bad_headers(dut):
    await fault_case(dut, "bad_headers")


@cocotb.test()
async def stalled_beam(dut):
    await fault_case(dut, "stalled_beam")


@cocotb.test()
async def stall_quarantine(dut):
    """A stall of STALL_GRAINS grains quarantines the beam and is logged once, the counters
    of both beams follow the model of the quarantine, and the released tiles are still all
    counted."""
    seed = 21
    run = Run("stall_quarantine", seed, stall_grains=STALL_GRAINS)
    assert run.reactions.events, "the model finds no stall, so the case tests nothing"
    dut._log.info("model reactions: state changes %s, stalls %s", run.reactions.changes,
                  run.reactions.events)
    bench, _, epoch, baseline, _ = await start(dut, run, seed,
                                               registers=[("STALL_GRAINS", STALL_GRAINS)])
    await send(bench, run, epoch)
    tiles = [run.tiles(beam) for beam in range(run.config.beams)]
    counters = await settled_counters(bench, run, baseline, tiles)
    problems = check_counters(run, counters, dut._log)
    tile = GROUP_CHANNELS * run.config.span
    for beam, values in counters.items():
        released = tile * values["CountReceived"] + values["CountFlaggedGap"] \
            + values["CountFlaggedReject"]
        if released != tile * tiles[beam]:
            problems.append(f"beam {beam}: {released} channel-samples received or flagged, "
                            f"{tile * tiles[beam]} released")

    # Check the quarantine and the whole log
    await bench.registers.write("BEAM_SELECT", 1)
    state = await bench.registers.read("BEAM_STATE")
    dut._log.info("beam 1 state %d after a stall of 5 grains against STALL_GRAINS %d", state,
                  STALL_GRAINS)
    if state != QUARANTINE_STATE:
        problems.append(f"beam 1 state {state}, expected QUARANTINE")
    entries, overflow = await closed_log(bench)
    problems += check_log(run, entries, overflow, dut._log)
    for problem in problems:
        dut._log.error("%s", problem)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


@cocotb.test()
async def deep_track_loss(dut):
    """A lost packet of the top channel group reaches the deepest level-2 row, whose track
    spans the largest sweep. Every row grain equals the model and its own track sum, no count
    of beam 1 falls below the valid samples behind its window, every input sample is passed on
    or counted as flagged, and the gap is logged once."""
    run = Run("deep_track_loss", 21, DEEP_ROUNDS)
    grains = deepest_row_differs(run)
    reach = (DEEP_SEQUENCE * run.config.span + 4 * run.config.delay) // GRAIN_SAMPLES
    dut._log.info("model: the lost packet changes the deepest level-2 row at grains %s, the "
                  "largest sweep reaches it at grain %d", grains, reach)
    assert grains and grains[-1] >= reach, \
        "the deepest level-2 row does not read the lost top-channel packet at its largest lag"
    await fault_case(dut, "deep_track_loss", rounds=DEEP_ROUNDS, cycle_limit=DEEP_CYCLE_LIMIT,
                     tracks=True)


@cocotb.test()
async def sequence_jump(dut):
    """Beam 1 skips ahead once and no other beam confirms the jump. Beam 0's rows and counters
    equal a clean run, so it sees no gap or late drop, beam 1 loses only the jumped tile, and
    the jump and the gap are each logged once. The jump's grain lies past the run, so LOG_CLOSE
    pushes its entry."""
    run = Run("sequence_jump", 21)
    jumps = [event for event in run.faulted.events if event.kind == "ErrSeqJump"]
    dut._log.info("model: jump events %s", jumps)
    assert jumps and all(event.detail == 0 for event in jumps), \
        "the model does not reject the jump as unconfirmed, so the case tests nothing"
    await fault_case(dut, "sequence_jump", close=True)


@cocotb.test()
async def log_overflow(dut):
    """With LOG_SPAN_MAX of 1 every duplicate packet is an entry of its own, and more of them
    arrive than the log queue holds while the host reads nothing. The queue keeps the first 64
    entries of each key in order, LOG_OVERFLOW counts the events of the rest, and the
    LOG_OVERFLOW interrupt is raised, drives irq_o while enabled and clears."""
    seed = 21
    run = Run("duplicate_burst", seed)
    expected = run.log_entries(span_max=1)
    lost = sum(entry.count for entry in expected) - LOG_QUEUE_ENTRIES
    dut._log.info("model: %d entries of one event each, %d beyond the queue", len(expected),
                  lost)
    assert lost > 0, "the model's entries fit in the queue, so nothing overflows"
    bench, _, epoch, baseline, _ = await start(dut, run, seed, registers=[("LOG_SPAN_MAX", 1)])
    registers = bench.registers
    await registers.write("IRQ_STATUS", 1 << LOG_OVERFLOW_IRQ)
    await send(bench, run, epoch)
    tiles = [run.tiles(beam) for beam in range(run.config.beams)]
    counters = await settled_counters(bench, run, baseline, tiles)
    problems = check_counters(run, counters, dut._log)

    # Check the interrupt before the host touches the log
    await bench.clock.cycles(CLOSE_SCAN_CYCLES)
    for enabled in (False, True):
        await registers.write("IRQ_ENABLE", int(enabled) << LOG_OVERFLOW_IRQ)
        await bench.clock.cycles(IRQ_LAG)
        status = await registers.read("IRQ_STATUS")
        line = value_of(bench.dut.irq_o)
        dut._log.info("IRQ_ENABLE.LOG_OVERFLOW %d: IRQ_STATUS 0x%02x, irq_o %s", enabled,
                      status, line)
        if not status >> LOG_OVERFLOW_IRQ & 1:
            problems.append(f"IRQ_STATUS 0x{status:02x} without LOG_OVERFLOW after the overflow")
        if line != int(enabled):
            problems.append(f"irq_o {line} with LOG_OVERFLOW set and enable {int(enabled)}")

    # Check the queue against the model, key by key in order
    entries, overflow = await drain_log(bench)
    dut._log.info("log queue: %d entries, LOG_OVERFLOW %d, model %d and %d", len(entries),
                  overflow, LOG_QUEUE_ENTRIES, lost)
    if len(entries) != LOG_QUEUE_ENTRIES:
        problems.append(f"{len(entries)} entries queued, the queue holds {LOG_QUEUE_ENTRIES}")
    if overflow != lost:
        problems.append(f"LOG_OVERFLOW {overflow}, model {lost}")
    model_keys, queued_keys = {}, {}
    for entry in expected:
        model_keys.setdefault(entry.key(), []).append(fields_of_entry(entry))
    for entry in entries:
        queued_keys.setdefault((entry.kind, entry.unit, entry.beam), []).append(
            fields_of_entry(entry))
    for key, queued in queued_keys.items():
        if queued != model_keys.get(key, [])[:len(queued)]:
            problems.append(f"entries of {key} {queued} are not the first of the model's "
                            f"{model_keys.get(key, [])[:len(queued)]}")

    # Clear the count and the interrupt
    await registers.write("LOG_OVERFLOW", 0)
    cleared = await registers.read("LOG_OVERFLOW")
    await registers.write("IRQ_STATUS", 1 << LOG_OVERFLOW_IRQ)
    await bench.clock.cycles(IRQ_LAG)
    status = await registers.read("IRQ_STATUS")
    line = value_of(bench.dut.irq_o)
    dut._log.info("after the clears: LOG_OVERFLOW %d, IRQ_STATUS 0x%02x, irq_o %s", cleared,
                  status, line)
    if cleared:
        problems.append(f"LOG_OVERFLOW {cleared} after a write")
    if status >> LOG_OVERFLOW_IRQ & 1 or line:
        problems.append(f"IRQ_STATUS 0x{status:02x} and irq_o {line} after the clear")
    for problem in problems:
        dut._log.error("%s", problem)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


def fields_of_entry(entry):
    return (entry.first, entry.last, entry.count, entry.detail)

"""End-to-end cases under traffic"""

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly

from nspmodel import Model
from nspmodel.config import Config, register_values
from nspmodel.dedisperse import Pulse
from nspmodel.packets import build_packet
from nspmodel.plan import compute_plan
from nsptb.bench import INIT_LIMIT, Bench
from nsptb.bringup import (RESET_CHANNELS, RESET_SPAN, bring_up, commit, frame_packet,
                           load_plan, wait_applied, write_enables)
from nsptb.clocking import value_of
from nsptb.counters import read_counter, read_counters
from nsptb.monitors import HostRingReader, RowStreamMonitor
from nsptb.packets import PacketStream
from nsptb.pacing import PacedSender, by_grain, input_interval
from tb_datapath import (DESCRIPTOR_BYTES, GRAIN_SAMPLES, NOISE_MEAN, NOISE_SIGMA,
                         RING_BASE, RING_SLOTS, ItemChecker, check_descriptors, check_triggers,
                         expected_items, pulse_grains, pulse_power, run_config)

CYCLE_LIMIT = 3_000_000
DRAIN_CYCLES = 2000
INGEST_COUNTERS = ("CountReceived", "CountFlaggedGap", "CountFlaggedReject", "CountFlaggedShort",
                   "CountFlaggedOff", "CountFlaggedQuar", "CountDuplicate", "CountLate",
                   "CountCrcFail", "CountHeaderFail", "CountDroppedOff")
PLAN_BANK_LSB = 16
PLAN_INDEX_LSB = 2
PLAN_WORDS = 4
PLAN_ENTRY = 5
PLAN_BUSY_LSB = 8
RING_POLL_CYCLES = 500
RING_IDLE_POLLS = 4
EPOCH_BUSY_LSB = 12
EPOCH_BUSY_MASK = 0xF
SETTLE_LIMIT = 200_000


class Run:
    """One run of the block against the model, from bring-up to the drained outputs."""

    def __init__(self, dut, config, grains, seed, power=None, bench_options=None,
                 frame_grains=None, ring_slots=RING_SLOTS, bench=None, monitor=None):
        self.dut = dut
        self.config = config
        self.grains = grains
        self.seed = seed
        self.frame_grains = frame_grains
        self.plan = compute_plan(config.channels, config.delay, config.top_frequency,
                                 config.bottom_frequency)
        self.bench = bench or Bench(dut, seed=seed, cycle_limit=CYCLE_LIMIT,
                                    **(bench_options or {}))
        self.monitor = monitor or RowStreamMonitor(dut, self.bench.clock, self.bench.watchdog)
        self.ring = HostRingReader(self.bench.registers, self.bench.memory, self.bench.clock,
                                   RING_BASE, ring_slots, watchdog=self.bench.watchdog)
        self.stream = PacketStream(beams=config.beams, channels=config.channels,
                                   span=config.span, seed=seed, power=power)
        self.packets = self.stream.ordered(grains // config.grains_per_span)
        self.epoch = None
        self.results = None
        self.checker = None

    async def bring_up(self, start=True):
        """Reset unless the bench is already running, initialize, set up the ring and bring
        the run's geometry up."""
        bench = self.bench
        if start:
            bench.start()
            self.monitor.start()
            await bench.reset()
            await bench.wait_init()
        await self.ring.configure()
        bench.memory.add_client("ring", RING_BASE, RING_BASE + self.ring.slots * DESCRIPTOR_BYTES)
        self.epoch = await bring_up(bench, self.config, self.plan, self.frame_grains)

    def model(self, **options):
        """Run the model over the run's packets and return its results."""
        model = Model(self.config, plan=self.plan, epoch=self.epoch, **options)
        self.results = model.run([build_packet(packet.beam, packet.first_channel,
                                               packet.sequence, packet.power)
                                  for packet in self.packets])
        self.checker = ItemChecker(expected_items(self.results.row_beats), self.monitor,
                                   self.dut._log)
        self.checker.position = len(self.monitor.beats)
        self.dut._log.info("%d packets, model expects %d items, %d descriptors, %d triggers",
                           len(self.packets), len(self.checker.expected),
                           len(self.results.descriptors), len(self.results.triggers))
        return self.results

    async def send(self, first=0, last=None):
        """Send the packets of grains first to last - 1, waiting for the enabling commit on
        the first round."""
        span_grains = self.config.grains_per_span
        per_round = self.config.beams * self.config.groups
        last = self.grains if last is None else last
        chunk = self.packets[first // span_grains * per_round:last // span_grains * per_round]
        sender = cocotb.start_soon(self.bench.axis.send(chunk, self.stream))
        if first == 0:
            await wait_applied(self.bench, sender)
        assert await sender, "reset cut the packet input short"
        self.bench.log.info("grains %d to %d sent at cycle %d", first, last - 1,
                            self.bench.clock.cycle)

    async def wait_grain(self, beam, grain, level=0):
        """Wait until the row stream has shown the item of a beam, grain and level."""
        def seen():
            return any((item["header"]["beam"], item["header"]["grain"],
                        item["header"]["level"]) == (beam, grain, level)
                       for item in self.monitor.items)
        await self.bench.watchdog.wait_for(seen, f"item of beam {beam} grain {grain}")

    async def check_rows(self):
        """Compare every item with the model, then watch for extra beats."""
        checker = self.checker
        await self.bench.watchdog.wait_for(checker.update, "every expected item or a mismatch")
        if not checker.mismatches:
            await self.bench.clock.cycles(DRAIN_CYCLES)
            checker.update()
            if checker.current is not None:
                checker.mismatches.append("a partial item after the expected ones")
        assert not checker.mismatches, f"first mismatch: {checker.mismatches[0]}"
        self.dut._log.info("%d items match the model", checker.items)
        for line in self.bench.memory.report():
            self.dut._log.info("memory %s", line)

    async def wait_idle(self):
        """Wait until no epoch has items in flight.

        The boxcar and the cluster unit still hold items after the last row beat has passed
        the monitor, so the ring and the candidate counters are read only once STATUS.EPOCH_BUSY
        is clear."""
        registers = self.bench.registers
        start = self.bench.clock.cycle
        while (await registers.read("STATUS")) >> EPOCH_BUSY_LSB & EPOCH_BUSY_MASK:
            assert self.bench.clock.cycle - start < SETTLE_LIMIT, \
                f"STATUS.EPOCH_BUSY still set {SETTLE_LIMIT} cycles after the last row"
            await self.bench.clock.cycles(RING_POLL_CYCLES)

    async def settle(self):
        """Wait until no epoch has items in flight, then read the ring until it stays idle."""
        await self.wait_idle()
        idle = 0
        while idle < RING_IDLE_POLLS:
            await self.bench.clock.cycles(RING_POLL_CYCLES)
            idle = 0 if await self.ring.drain() else idle + 1
        self.dut._log.info("no item in flight and the ring idle at cycle %d",
                           self.bench.clock.cycle)

    async def ingest_counters(self):
        return await read_counters(self.bench.registers, INGEST_COUNTERS,
                                   range(self.config.beams))


def search_config(beams, channels, delay, seed, **changes):
    config = run_config(beams, channels, delay, seed, search=True)
    for name, value in changes.items():
        setattr(config, name, value)
    return config


def level0_pulses(config):
    """Three pulses in the level-0 sweep range, spread over the beams and the run."""
    delay = config.delay
    return [(0, Pulse(0.375 * delay, 2, int(0.75 * delay), 20.0)),
            (1 % config.beams, Pulse(0.75 * delay, 4, int(1.1 * delay), 20.0)),
            (0, Pulse(0.6 * delay, 1, int(1.5 * delay), 25.0))]


def frame_counters():
    """Counters of the bring-up's frame packet on beam 0, an OFF beam of the reset geometry."""
    config = Config(beams=1, channels=RESET_CHANNELS, delay=RESET_CHANNELS, span=RESET_SPAN)
    model = Model(config, state_changes={0: {0: "off"}})
    packet = frame_packet()
    results = model.run([[word for word, _ in packet.beats()]], input_stopped=False)
    return results.counters[0]


def check_ingest(counters, results, log):
    """Ingest counters equal the model's, with the frame packet added on beam 0."""
    frame = frame_counters()
    for beam, values in counters.items():
        expected = {name: results.counters[beam][name] + (frame[name] if beam == 0 else 0)
                    for name in INGEST_COUNTERS}
        assert values == expected, f"beam {beam} ingest counters {values}, model {expected}"
        log.info("beam %d ingest counters match the model: %s", beam,
                 {name[5:]: value for name, value in values.items() if value})


@cocotb.test()
async def trigger_backpressure(dut):
    """trig_ready_i held low for the whole run, then random: every trigger event is sent
    in order or counted as overflow, and rows and descriptors equal the model."""
    config = search_config(2, 64, 64, seed=51)
    pulses = level0_pulses(config)
    grains = pulse_grains(config, pulses)
    power = pulse_power(config, pulses, np.random.default_rng(51), grains * GRAIN_SAMPLES)
    run = Run(dut, config, grains, 51, power, bench_options={"trigger_ready": 0.0})
    await run.bring_up()
    results = run.model()
    assert len(results.triggers) >= 2, "the model raised fewer than two triggers"
    await run.send()
    await run.check_rows()

    # Release the port with random back-pressure and take what the queue held
    sent_before = len(run.bench.triggers.records)
    assert sent_before == 0, f"{sent_before} trigger records taken with trig_ready_i low"
    run.bench.triggers.ready_probability = 0.3
    await run.bench.clock.cycles(DRAIN_CYCLES)
    records = run.bench.triggers.records
    overflow = await read_counter(run.bench.registers, "CountTriggerOverflow")
    dut._log.info("%d trigger records after the release, %d counted as overflow, model %d "
                  "events", len(records), overflow, len(results.triggers))
    assert len(records) + overflow == len(results.triggers), \
        "trigger records and overflow count do not add up to the model's trigger events"
    check_triggers(dut._log, results.triggers[:len(records)], records)
    await run.ring.drain()
    check_descriptors(dut._log, results.descriptors, run.ring.descriptors)


async def commit_with_open_clusters(dut, disable):
    """Commit at the frame boundary of grain 8 while beam 1's pulse has an open cluster,
    either disabling beam 1 or changing no setting, and compare everything with the model."""
    frame = 4
    config = search_config(2, 64, 64, seed=52)
    switch = 2 * frame
    pulses = [(1, Pulse(24.0, 4, switch * GRAIN_SAMPLES - 3, 25.0)),
              (0, Pulse(40.0, 2, 12 * GRAIN_SAMPLES, 20.0))]
    grains = pulse_grains(config, pulses)
    power = pulse_power(config, pulses, np.random.default_rng(52), grains * GRAIN_SAMPLES)
    run = Run(dut, config, grains, 52, power, frame_grains=frame)
    await run.bring_up()
    next_epoch = (run.epoch + 1) % 4
    changes = {switch: {1: "off"}} if disable else {}
    results = run.model(state_changes=changes, epoch_changes={switch: next_epoch})
    flushed = [candidate for candidate in results.candidates
               if candidate.beam == 1 and candidate.flushed]
    assert len(flushed) == int(disable), \
        f"the model flushes {len(flushed)} candidates of beam 1, not {int(disable)}"
    dut._log.info("model: epoch %d from grain %d, beam 1 %s", next_epoch, switch,
                  "leaves with one open cluster" if disable else "stays enabled")

    # Commit after the frame boundary before the switch has passed
    await run.send(0, switch - 2)
    await run.wait_grain(1, switch - 3)
    await write_enables(run.bench, [0] if disable else [0, 1])
    await commit(run.bench)
    await run.send(switch - 2)
    await run.check_rows()
    await run.settle()
    counts = await read_counters(run.bench.registers, ("CountCandidates", "CountTriggers"),
                                 range(config.beams))
    dut._log.info("candidate and trigger counters %s", counts)
    check_triggers(dut._log, results.triggers, run.bench.triggers.records)
    check_descriptors(dut._log, results.descriptors, run.ring.descriptors)
    await run.bench.registers.write("BEAM_SELECT", 1)
    state = await run.bench.registers.read("BEAM_STATE")
    if disable:
        assert state == 0, f"beam 1 is in state {state} after the disable, expected OFF"


@cocotb.test()
async def beam_disabled_with_open_cluster(dut):
    """Beam 1 is disabled while a pulse's cluster is open. Its last item is a flush item,
    the cluster leaves as one flushed candidate, and beam 0 runs on unchanged."""
    await commit_with_open_clusters(dut, disable=True)


@cocotb.test()
async def plain_commit_with_open_cluster(dut):
    """A commit that changes nothing but the epoch, while clusters are open in both beams."""
    await commit_with_open_clusters(dut, disable=False)


@cocotb.test()
async def plan_bank_and_shift_commit(dut):
    """A commit under traffic that switches to plan bank 1, loaded with another band's plan,
    and sets the first far stage's shift bit at every level. Every beam primes at the frame
    boundary, so the rows before it follow the old plan and the rows from it follow the new
    plan with the history before it read as empty."""
    frame = 4
    switch = 2 * frame
    grains = switch + 6
    old = run_config(2, 128, 64, seed=58)
    new = run_config(2, 128, 64, seed=58)
    new.plan_bank, new.far_shift = 1, 0x010101
    new.top_frequency, new.bottom_frequency = 1400.0, 1100.0
    run = Run(dut, old, grains, 58, frame_grains=frame)
    await run.bring_up()
    next_epoch = (run.epoch + 1) % 4
    new_plan = compute_plan(new.channels, new.delay, new.top_frequency, new.bottom_frequency)

    # Expect the old plan's items before the switch and the new plan's from it
    packets = [build_packet(packet.beam, packet.first_channel, packet.sequence, packet.power)
               for packet in run.packets]
    before = Model(old, plan=run.plan, epoch=run.epoch).run(packets)
    after = Model(new, plan=new_plan, prime_start=switch, epoch=next_epoch).run(packets)
    expected = [item for item in expected_items(before.row_beats)
                if item["header"]["grain"] < switch]
    expected += [item for item in expected_items(after.row_beats)
                 if item["header"]["grain"] >= switch]
    run.checker = ItemChecker(expected, run.monitor, dut._log)
    run.checker.position = len(run.monitor.beats)
    dut._log.info("model: %d items, plan bank %d from grain %d with far shift 0x%06x",
                  len(expected), new.plan_bank, switch, new.far_shift)

    # Load bank 1 and commit the new mode after the frame boundary before the switch
    await run.send(0, switch - 2)
    await run.wait_grain(1, switch - 3)
    await load_plan(run.bench, new_plan, new.plan_bank)
    values = register_values(new)
    await run.bench.registers.write("MODE", values["MODE"])
    await run.bench.registers.write("FAR_SHIFT", values["FAR_SHIFT"])
    await commit(run.bench)
    await run.send(switch - 2)
    await run.check_rows()
    prime_starts = []
    for beam in range(old.beams):
        await run.bench.registers.write("BEAM_SELECT", beam)
        prime_starts.append(await run.bench.registers.read("BEAM_PRIME_START"))
    assert prime_starts == [switch] * old.beams, \
        f"BEAM_PRIME_START {prime_starts}, expected grain {switch} for every beam"


async def plan_writes_refused(registers, bank, entry, words):
    """Write one plan entry word by word and return which words PSLVERR refused."""
    await registers.write("PLAN_ADDRESS", bank << PLAN_BANK_LSB | entry << PLAN_INDEX_LSB)
    refused = []
    for word in words:
        result = await registers.write("PLAN_DATA", word, expect_error=None)
        refused.append(result.error)
    return refused


async def plan_entry(registers, bank, entry):
    """Read the four words of one plan entry."""
    await registers.write("PLAN_ADDRESS", bank << PLAN_BANK_LSB | entry << PLAN_INDEX_LSB)
    return [await registers.read("PLAN_DATA") for _ in range(PLAN_WORDS)]


async def plan_busy(registers):
    return (await registers.read("STATUS")) >> PLAN_BUSY_LSB & 0x3


@cocotb.test()
async def plan_bank_busy(dut):
    """Under traffic on plan bank 0, PLAN_DATA writes to bank 0 return PSLVERR and change
    nothing, while bank 1 takes them. STATUS.PLAN_BUSY shows bank 0 busy during the traffic
    and after it while the beams stay enabled, and every row follows bank 0's plan."""
    config = run_config(2, 64, 64, seed=57)
    grains = 6
    run = Run(dut, config, grains, 57)
    await run.bring_up()
    run.model()
    registers = run.bench.registers
    problems = []

    # Write both banks while the items of the first grains are in flight
    await run.send(0, 3)
    await run.wait_grain(1, 1)
    for round_number, phase in enumerate(("under traffic", "after the traffic")):
        busy = await plan_busy(registers)
        stored = await plan_entry(registers, 0, PLAN_ENTRY)
        refused = await plan_writes_refused(registers, 0, PLAN_ENTRY,
                                            [~word & 0xFFFF_FFFF for word in stored])
        kept = await plan_entry(registers, 0, PLAN_ENTRY)
        pattern = [0x5A00_0000 | round_number << 8 | word for word in range(PLAN_WORDS)]
        taken = await plan_writes_refused(registers, 1, PLAN_ENTRY, pattern)
        loaded = await plan_entry(registers, 1, PLAN_ENTRY)
        dut._log.info("%s: PLAN_BUSY 0b%s, bank 0 writes refused %s, bank 1 writes refused "
                      "%s", phase, format(busy, "02b"), refused, taken)
        if busy != 0b01:
            problems.append(f"{phase}: STATUS.PLAN_BUSY 0b{busy:02b}, expected bank 0 only")
        if refused != [True] * PLAN_WORDS:
            problems.append(f"{phase}: bank 0 writes answered with PSLVERR {refused}")
        if kept != stored:
            problems.append(f"{phase}: bank 0 entry {PLAN_ENTRY} {kept}, before the writes "
                            f"{stored}")
        if taken != [False] * PLAN_WORDS or loaded != pattern:
            problems.append(f"{phase}: bank 1 writes answered with PSLVERR {taken}, entry "
                            f"{loaded}, written {pattern}")
        if phase == "under traffic":
            await run.send(3)
            await run.check_rows()
    for problem in problems:
        dut._log.error("%s", problem)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


@cocotb.test()
async def memory_at_half_bandwidth(dut):
    """128 channels with one far stage, memory throttled to half of port peak at 300-cycle
    latency: no input loss, and rows, descriptors and triggers equal the model."""
    config = search_config(2, 128, 64, seed=54)
    pulses = [(0, Pulse(30.0, 2, 56, 20.0)), (1, Pulse(50.0, 4, 72, 20.0))]
    grains = pulse_grains(config, pulses)
    power = pulse_power(config, pulses, np.random.default_rng(54), grains * GRAIN_SAMPLES)
    run = Run(dut, config, grains, 54, power,
              bench_options={"memory_options": {"share": 0.5, "latency": 300}})
    await run.bring_up()
    results = run.model()
    await run.send()
    await run.check_rows()
    check_ingest(await run.ingest_counters(), results, dut._log)
    await run.ring.drain()
    check_descriptors(dut._log, results.descriptors, run.ring.descriptors)
    check_triggers(dut._log, results.triggers, run.bench.triggers.records)
    stats = run.bench.memory.stats
    beats = sum(s.read_beats + s.write_beats for s in stats.values())
    dut._log.info("%d memory beats over %d items at a 50%% throttle", beats, run.checker.items)


@cocotb.test()
async def reset_in_traffic_then_rerun(dut):
    """Reset while items are in flight and memory requests are outstanding. The block
    initializes again with every port quiet, and a new run from bring-up equals the model."""
    config = search_config(2, 64, 64, seed=55)
    pulses = level0_pulses(config)
    grains = pulse_grains(config, pulses)
    power = pulse_power(config, pulses, np.random.default_rng(55), grains * GRAIN_SAMPLES)
    first = Run(dut, config, grains, 55, power)
    await first.bring_up()
    bench = first.bench

    # Send at the input rate, because the grain buffer takes a short run at port peak at once
    paced = by_grain(first.packets)
    pacer = PacedSender(bench.axis, bench.clock, dut._log,
                        input_interval(config.beams, config.channels), bench.clock.cycle)
    sender = cocotb.start_soon(pacer.run(paced, first.stream))
    await wait_applied(bench, sender)
    await first.wait_grain(1, 4)
    outstanding = len(bench.memory.reads) + len(bench.memory.writes)
    dut._log.info("reset at cycle %d with %d memory requests outstanding", bench.clock.cycle,
                  outstanding)
    await bench.clock.assert_reset()
    sent = len(pacer.finished)
    sender.cancel()
    bench.axis.valid.value = 0
    bench.axis.last.value = 0
    await bench.clock.cycles(6)
    await bench.clock.release_reset()
    dut._log.info("reset cut the input after %d of %d grains", sent, len(paced))
    assert sent < len(paced), "every grain was sent before the reset"
    state = {"done": False}
    quiet = cocotb.start_soon(bench.watch_quiet(lambda: state["done"], "re-initialization"))
    await bench.wait_init()
    state["done"] = True
    checked = await quiet
    dut._log.info("ports quiet for %d cycles of re-initialization", checked)

    # Run again on the same bench, from bring-up, with new noise
    power = pulse_power(config, pulses, np.random.default_rng(56), grains * GRAIN_SAMPLES)
    second = Run(dut, config, grains, 56, power, bench=bench, monitor=first.monitor)
    triggers_before = len(bench.triggers.records)
    await second.bring_up(start=False)
    results = second.model()
    await second.send()
    await second.check_rows()
    check_ingest(await second.ingest_counters(), results, dut._log)
    await second.ring.drain()
    check_descriptors(dut._log, results.descriptors, second.ring.descriptors)
    check_triggers(dut._log, results.triggers, bench.triggers.records[triggers_before:])


@cocotb.test()
async def first_cycle_after_init(dut):
    """A packet presented from reset release is taken from the first cycle of the
    init-done interrupt, and a plan window read started in that cycle succeeds."""
    bench = Bench(dut, seed=57)
    bench.start()
    await bench.clock.assert_reset()
    await bench.clock.cycles(8)
    await bench.clock.release_reset()
    registers = bench.registers
    await registers.write("IRQ_ENABLE", 1 << registers.const("IrqInitDone"))
    packet = frame_packet()
    sender = cocotb.start_soon(bench.axis.send([packet]))

    # Find the first cycle with irq_o high, and start the window read at the next falling edge
    bench.watchdog.paused = True
    raised = None
    while raised is None:
        await FallingEdge(bench.clock.clk)
        await ReadOnly()
        if value_of(dut.irq_o):
            raised = bench.clock.cycle
        assert bench.clock.cycle < INIT_LIMIT, f"no init-done interrupt in {INIT_LIMIT} cycles"
    bench.watchdog.paused = False
    await FallingEdge(bench.clock.clk)
    result = await bench.apb.transfer(registers.address("PLAN_DATA"), write=False,
                                      expect_error=None, now=True)
    assert not result.error, f"plan window read from cycle {raised + 1} ended with PSLVERR"
    assert await sender, "reset cut the packet short"
    first_taken = bench.axis.accepted[0][0]
    dut._log.info("init-done interrupt at cycle %d, first beat taken at cycle %d, window read "
                  "done at cycle %d", raised, first_taken, result.cycle)
    assert first_taken <= raised + 1, \
        f"first beat taken at cycle {first_taken}, after the interrupt at cycle {raised}"
    status = await registers.read("STATUS")
    assert status >> bench.init_done_bit() & 1, "STATUS.INIT_DONE clear after the interrupt"
    await bench.clock.cycles(200)
    received = await read_counter(registers, "CountReceived")
    assert received == 1, f"CountReceived {received} after the first packet, expected 1"

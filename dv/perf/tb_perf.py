"""Performance cases at the input rate"""

import dataclasses
import os
import time

import cocotb
import numpy as np

from nspmodel import Model
from nspmodel.budget import ALLOWANCE_BEATS, TOP_BAND, TOP_CHANNELS, TOP_DELAY, estimate
from nspmodel.dedisperse import Pulse
from nspmodel.packets import build_packet
from nspmodel.plan import compute_plan
from nsptb.bench import Bench
from nsptb.bringup import beam_stride, bring_up, expected_received, wait_applied
from nsptb.counters import read_counter, read_counters
from nsptb.monitors import HostRingReader
from nsptb.packets import PacketStream
from nsptb.pacing import GRAIN_SAMPLES, ScheduledSender, input_interval, wait_cycles
from nsptb.svpackage import nsp_pkg
from ports import CLIENTS, PortMonitor
from tb_census import RING_INTERVAL, ring_share_problems
from tb_datapath import DESCRIPTOR_BYTES, RING_BASE, RING_SLOTS, check_triggers, pulse_power, \
    run_config

# Sizes as (beams, channels, D)
TOP_SIZE = (2, TOP_CHANNELS, TOP_DELAY)
SCALED_SIZE = (2, 1024, 1024)
MANY_BEAMS_SIZE = (64, 128, 128)

SEED = 41
MEMORY = {"latency": 300, "share": 0.5}
INIT_LIMIT = 50_000_000
IDLE_LIMIT = 400_000
POLL_CYCLES = 1000
SPEED_CYCLES = 20_000
QUIET_CYCLES = 20_000
TAIL_PERIODS = 2
GROUP_CHANNELS = 32

# The long suite runs the scaled case on the reduced build, whose package differs
REDUCED = os.environ.get("NSP_PERF_REDUCED", "0") == "1"

# Grain periods before the pipe is full, and grain periods measured after it
FILL_GRAINS = 2
RATE_GRAINS = int(os.environ.get("NSP_PERF_GRAINS", "8"))
STORM_GRAINS = int(os.environ.get("NSP_PERF_STORM_GRAINS", "16"))

# Ingest counters that show input loss, each of which must stay 0
LOSS_COUNTERS = ("CountFlaggedGap", "CountFlaggedReject", "CountFlaggedShort", "CountDuplicate",
                 "CountLate", "CountCrcFail", "CountHeaderFail")

# A candidate threshold of S/N 1 (Q10.6) lets noise pass in many searched windows, and linking
# lengths of 0 make nearly every hit a cluster of its own. Only rows whose sweep fits in the
# samples since the prime start are searched, so the candidates of a grain grow with the grains
# since the prime start. The queue counts as held full through a grain period when its overflow
# count grows in every quarter of the period, and the ring must then write at its share.
STORM_THRESHOLD = 64
STORM_LINK = 0
STORM_QUARTERS = 4
STORM_HELD_PERIODS = 2
RING_SHARE_FLOOR = 0.95

DESCRIPTOR_NORMAL = 0
DESCRIPTOR_OVERFLOW = 1

# Trigger latency settings. A slow noise estimate keeps one pulse from lowering the S/N of the
# next on nearby rows, and short linking lengths keep pulses two grains apart in separate
# clusters.
LATENCY_TARGET = 16
LATENCY_SNR = 24.0
LATENCY_NOISE_SHIFT = 12
LATENCY_LINK = 4
LATENCY_TAIL_GRAINS = 3
LATENCY_WATCH = 4

# Pulses as (level, sweep, input sample that completes the boxcar). With these seeds the
# model's triggers complete at every position of a grain that each level has. Levels 1 and 2
# search sweeps above D, so at the top size their first windows close after more than 4,096
# input samples, over 500 grain periods. They run at 128 channels and D = 128 instead.
LATENCY_SEED = 39
TOP_PULSES = ((0, 12, 16), (0, 12, 33), (0, 12, 50), (0, 12, 67), (0, 12, 84), (0, 12, 101),
              (0, 12, 118), (0, 12, 135), (0, 12, 152))
LEVELS_SIZE = (2, 128, 128)
LEVELS_SEED = 50
LEVELS_PULSES = ((0, 12, 16), (0, 12, 33), (0, 12, 50), (0, 12, 67), (0, 12, 84), (0, 12, 101),
                 (0, 12, 118), (0, 12, 135), (1, 150, 160), (1, 170, 193), (1, 190, 226),
                 (1, 150, 259), (1, 170, 292), (1, 190, 325), (1, 150, 358), (2, 300, 403),
                 (2, 360, 423), (2, 330, 443))


def size_config(size, search=False, **changes):
    """Settings of one size on the estimator's band."""
    beams, channels, delay = size
    config = dataclasses.replace(run_config(beams, channels, delay, SEED, search=search),
                                 top_frequency=TOP_BAND[0], bottom_frequency=TOP_BAND[1])
    return dataclasses.replace(config, **changes)


def size_plan(config):
    return compute_plan(config.channels, config.delay, config.top_frequency,
                        config.bottom_frequency)


def decode_descriptor(raw):
    """Fields of a host ring descriptor that the overflow accounting needs."""
    data = raw.to_bytes(DESCRIPTOR_BYTES, "little")
    return {"sequence": int.from_bytes(data[0:4], "little"), "type": data[4],
            "beam": int.from_bytes(data[6:8], "little"),
            "lost": int.from_bytes(data[52:56], "little")}


class Run:
    """One run of noise at the input rate, sent by the worst case of the input schedule."""

    def __init__(self, dut, config, plan, grains, name):
        self.dut = dut
        self.log = dut._log
        self.config = config
        self.plan = plan
        self.grains = grains
        self.name = name
        self.interval = input_interval(config.beams, config.channels)
        self.period = GRAIN_SAMPLES * self.interval
        self.packets_per_span = config.beams * config.channels // GROUP_CHANNELS

        # Scale the top size's allowance per beam by the channels, so that every size may use
        # half of the port's beats in a grain period
        self.allowance = ALLOWANCE_BEATS * config.channels / TOP_CHANNELS
        cycle_limit = int((grains + 2 * TAIL_PERIODS + 4) * self.period) + INIT_LIMIT
        self.bench = Bench(dut, seed=SEED, idle_limit=IDLE_LIMIT, cycle_limit=cycle_limit,
                           memory_options=MEMORY)
        self.bench.triggers.package = nsp_pkg(REDUCED)
        self.ring = HostRingReader(self.bench.registers, self.bench.memory, self.bench.clock,
                                   RING_BASE, RING_SLOTS, decode=decode_descriptor,
                                   watchdog=self.bench.watchdog)
        self.monitor = PortMonitor(dut, self.bench.clock, self.bench.memory, plan,
                                   beam_stride(plan), config.beams,
                                   (RING_BASE, RING_BASE + RING_SLOTS * DESCRIPTOR_BYTES))
        self.sender = None
        self.epoch = None
        self.started = time.monotonic()

    async def start(self, stream):
        """Reset, initialize and configure the block, then start the scheduled input."""
        await self.configure()
        return await self.send(stream)

    async def configure(self):
        """Reset, initialize and configure the block, and keep the epoch of the run's items."""
        bench = self.bench
        self.log.info("%s: %d beams, %d channels, D = %d, %d grains, interval %.1f cycles, "
                      "grain period %.0f cycles, %d packets a span", self.name,
                      self.config.beams, self.config.channels, self.config.delay, self.grains,
                      self.interval, self.period, self.packets_per_span)
        bench.start()
        await bench.reset()
        bench.watchdog.paused = True
        await bench.wait_init(poll=1024, limit=INIT_LIMIT)
        bench.watchdog.paused = False
        self.log.info("%s: initialization done at cycle %d", self.name, bench.clock.cycle)
        await self.ring.configure()
        bench.memory.add_client("ring", RING_BASE, RING_BASE + RING_SLOTS * DESCRIPTOR_BYTES)
        self.epoch = await bring_up(bench, self.config, self.plan)

    async def send(self, stream):
        """Start the scheduled input of the stream's first grains and wait for the commit."""
        bench = self.bench

        # Build the packets in global order
        packets = stream.ordered(self.grains)
        self.log.info("%s: %d packets built", self.name, len(packets))

        # Count from the end of grain 0, so that window k holds grain k's delivery and work
        self.sender = ScheduledSender(bench.axis, bench.clock, self.log, self.interval,
                                      bench.clock.cycle, self.packets_per_span,
                                      self.config.span)
        self.log.info("%s: schedule slot %.1f cycles, reorder window %.0f cycles, %.3f beats a "
                      "cycle", self.name, self.sender.slot, self.sender.window,
                      len(packets[0].beats()) / self.sender.slot)
        self.monitor.start(self.window_start(0), self.period)
        cocotb.start_soon(self.report_speed())
        task = cocotb.start_soon(self.sender.run(packets, stream))
        await wait_applied(bench, task)
        return task

    async def report_speed(self):
        """Log the simulation's speed in cycles a second of wall time every SPEED_CYCLES."""
        clock = self.bench.clock
        while True:
            cycle, started = clock.cycle, time.monotonic()
            await wait_cycles(clock, SPEED_CYCLES)
            self.log.info("%s: cycle %d, %.0f cycles a second", self.name, clock.cycle,
                          (clock.cycle - cycle) / (time.monotonic() - started))

    def window_start(self, grain):
        return self.sender.span_end(grain)

    async def wait_window(self, grain):
        end = self.window_start(grain) + self.period
        clock = self.bench.clock
        if clock.cycle < end:
            await wait_cycles(clock, end - clock.cycle)

    async def finish(self, task):
        """Wait for the input, the last grain's period and the end of the memory requests.

        Returns False when requests still run TAIL_PERIODS grain periods after the last grain's
        period, which means that the block fell behind the input."""
        assert await task, "reset cut the packet input short"
        bench = self.bench
        end = self.window_start(self.grains - 1) + self.period
        quiet = 0
        previous = None
        while bench.clock.cycle < end or quiet < QUIET_CYCLES:
            await wait_cycles(bench.clock, POLL_CYCLES)
            requests = len(bench.memory.request_log)
            quiet = quiet + POLL_CYCLES if requests == previous else 0
            previous = requests
            bench.watchdog.progress(f"{self.name} tail")
            if bench.clock.cycle > end + TAIL_PERIODS * self.period:
                self.log.warning("%s: requests still running %d periods after the last grain's",
                                 self.name, TAIL_PERIODS)
                return False
        last_request = bench.clock.cycle - quiet
        self.log.info("%s: last memory request at cycle %d, %.2f grain periods after the last "
                      "grain's period began", self.name, last_request,
                      (last_request - self.window_start(self.grains - 1)) / self.period)
        return True

    def ring_beats(self, grain):
        table = self.monitor.beats()
        return sum(table[(grain, "cand", kind, None)] for kind in ("read", "write"))

    def report_window(self, grain):
        """Log one grain period's beats, intake and port activity. Returns the beats per beam."""
        table = self.monitor.beats()
        beams = self.config.beams
        ring = self.ring_beats(grain)
        per_beam = []
        for beam in range(beams):
            parts = []
            for client in CLIENTS:
                reads = table[(grain, client, "read", beam)]
                writes = table[(grain, client, "write", beam)]
                parts.append(f"{client} {reads:,} reads and {writes:,} writes")
            own = sum(table[(grain, client, kind, beam)] for client in CLIENTS
                      for kind in ("read", "write"))
            share = own + ring / beams
            per_beam.append(share)
            if beams <= 4 or share > self.allowance:
                self.log.info("%s: grain period %d beam %d: %s, ring share %.0f, %.0f beats of "
                              "%.0f allowed", self.name, grain, beam, ", ".join(parts),
                              ring / beams, share, self.allowance)
        totals = {client: sum(table[(grain, client, kind, beam)] for beam in range(beams)
                              for kind in ("read", "write")) for client in ("far", "boxcar")}
        cycle = self.bench.clock.cycle
        self.log.info("%s: grain period %d reported at cycle %d, %.0f cycles a second of wall "
                      "time since the start", self.name, grain, cycle,
                      cycle / (time.monotonic() - self.started))
        self.log.info("%s: grain period %d all beams: far %d beats, boxcar %d, ring %d, in all "
                      "%d, most of one beam %.0f of %.0f allowed", self.name, grain,
                      totals["far"], totals["boxcar"], ring,
                      totals["far"] + totals["boxcar"] + ring, max(per_beam), self.allowance)
        self.report_intake(grain)
        for name, producer, consumer, working, blocked, starved in self.monitor.activity(grain):
            self.log.info("%s: grain period %d %s (%s to %s): working %d, %s blocked %d, %s "
                          "starved %d cycles", self.name, grain, name, producer, consumer,
                          working, producer, blocked, consumer, starved)
        return per_beam

    def report_intake(self, grain):
        """Log how late the packets of one grain were taken against their schedule slots."""
        first = grain * self.packets_per_span
        taken = range(first, min(first + self.packets_per_span, len(self.sender.taken)))
        if not taken:
            return
        lateness = [self.sender.lateness(index) for index in taken]
        past = sum(1 for index in taken if self.sender.taken[index] > self.sender.deadline(index))
        self.log.info("%s: grain %d intake: packets taken %.0f cycles after their slots on "
                      "average and %.0f at most, %d of %d past the reorder window of %.0f cycles",
                      self.name, grain, sum(lateness) / len(lateness), max(lateness), past,
                      len(lateness), self.sender.window)

    async def report_each_window(self):
        """Log each grain period once it has ended."""
        for grain in range(self.grains):
            await self.wait_window(grain)
            self.report_window(grain)

    async def input_loss(self):
        """Log the ingest counters and return the beams and counters that show loss.

        Each beam must have received every packet of the run, and beam 0 also the packet that
        applied the geometry during the bring-up."""
        names = ("CountReceived",) + LOSS_COUNTERS
        counters = await read_counters(self.bench.registers, names, range(self.config.beams))
        lost = []
        for beam, values in counters.items():
            expected = expected_received(self.config, self.grains, beam)
            self.log.info("%s: ingest beam %d: %s", self.name, beam,
                          ", ".join(f"{name} {value}" for name, value in values.items()))
            if values["CountReceived"] != expected:
                lost.append((beam, "CountReceived", values["CountReceived"], expected))
            lost += [(beam, name, values[name], 0) for name in LOSS_COUNTERS if values[name]]
        return lost

    def late_packets(self):
        """Return (grain, packets, worst cycles) of every grain with a packet taken after its
        slot plus the reorder window."""
        grains = {}
        for index, cycles in self.sender.late():
            grain = index // self.packets_per_span
            count, worst = grains.get(grain, (0, 0))
            grains[grain] = (count + 1, max(worst, round(cycles)))
        late = [(grain, count, worst) for grain, (count, worst) in sorted(grains.items())]
        for grain, count, worst in late:
            self.log.info("%s: grain %d: %d packets taken past the reorder window, the worst %d "
                          "cycles past it", self.name, grain, count, worst)
        return late

    def traffic_windows(self):
        """Return the grain periods from the first to the last one that holds a memory request."""
        windows = [window for window, _, _, _ in self.monitor.beats()]
        return range(max(windows, default=self.grains - 1) + 1)

    def over_allowance(self, grains):
        """Return (grain, beam, beats) for every beam over the allowance in the given periods."""
        over = []
        for grain in grains:
            for beam, beats in enumerate(self.report_window(grain)):
                if beats > self.allowance:
                    over.append((grain, beam, round(beats)))
        return over

    def far_and_boxcar(self, grains):
        """Log the far engine's blocked and the boxcar's working cycles per grain period."""
        for grain in grains:
            activity = {name: (working, blocked)
                        for name, _, _, working, blocked, _ in self.monitor.activity(grain)}
            _, blocked = activity["far to item buffer"]
            working, _ = activity["far to boxcar"]
            self.log.info("%s: grain period %d: far engine blocked %d cycles (%.1f%%), "
                          "boxcar taking rows %d cycles (%.1f%%)", self.name, grain,
                          blocked, 100 * blocked / self.period, working,
                          100 * working / self.period)

    async def check_rate(self, task):
        """Run to the end and return the problems of the rate rules."""
        reporter = cocotb.start_soon(self.report_each_window())
        drained = await self.finish(task)
        await reporter

        # Report the measured periods again with their final counts, then the totals
        measured = range(FILL_GRAINS, self.grains)
        self.log.info("%s: final figures of the measured grain periods", self.name)
        over = self.over_allowance(measured)
        self.far_and_boxcar(measured)
        for line in self.bench.memory.report():
            self.log.info("%s: memory port %s", self.name, line)
        lost = await self.input_loss()
        late = self.late_packets()
        checks = (
            (drained, f"memory requests still run {TAIL_PERIODS} periods after the last grain's"),
            (not late, f"grains (grain, packets, worst cycles) with packets taken past their "
                       f"slot plus the reorder window: {late}"),
            (not lost, f"input lost (beam, counter, value, expected): {lost}"),
            (not over, f"grain periods (grain, beam, beats) over {self.allowance:.0f} beats: "
                       f"{over}"),
        )
        return self.problems(checks)

    def problems(self, checks):
        problems = [message for passed, message in checks if not passed]
        for problem in problems:
            self.log.error("%s: %s", self.name, problem)
        self.log.info("%s: %d of %d checks failed", self.name, len(problems), len(checks))
        return problems


def finish_case(problems):
    assert not problems, f"{len(problems)} checks failed, first: {problems[0]}"


async def rate_case(dut, name, size):
    """Noise at the input rate in FILL_GRAINS grain periods that fill the pipe and RATE_GRAINS
    measured ones, the memory at 300-cycle latency and a 50% throttle."""
    config = size_config(size)
    plan = size_plan(config)
    grains = FILL_GRAINS + RATE_GRAINS
    run = Run(dut, config, plan, grains, name)
    result = estimate(plan)
    far = sum(result.far[level]["read"] + result.far[level]["write"] for level in range(3))
    dut._log.info("%s: estimate per beam and grain period: far %.0f beats, boxcar %.0f, "
                  "search %.0f, allowance %.0f", name, far, result.search_beats - far,
                  result.search_beats, run.allowance)
    dut._log.info("%s: grain periods 0 to %d fill the pipe, %d to %d are measured", name,
                  FILL_GRAINS - 1, FILL_GRAINS, grains - 1)
    stream = PacketStream(beams=config.beams, channels=config.channels, span=config.span,
                          seed=SEED)
    task = await run.start(stream)
    finish_case(await run.check_rate(task))


@cocotb.test()
async def perf_many_beams(dut):
    """64 beams of 128 channels, D = 128, which fills the grain buffer and gives three items per
    beam and grain period. The bench cannot read the grain buffer's fill at the ports, so it
    reports the intake's lateness against the schedule instead."""
    await rate_case(dut, "many beams", MANY_BEAMS_SIZE)


@cocotb.test()
async def perf_rate_scaled(dut):
    """Two beams of 1,024 channels, D = 1,024, the engines' rate at a quarter of the top size."""
    await rate_case(dut, "rate scaled", SCALED_SIZE)


@cocotb.test()
async def perf_rate(dut):
    """Two beams of 4,096 channels, D = 4,096, three levels."""
    await rate_case(dut, "rate", TOP_SIZE)


async def overflow_per_quarter(run):
    """Read CountCandOverflow at every quarter of every grain period of the run and return
    {grain: [count at the start, after each quarter]}."""
    registers = run.bench.registers
    clock = run.bench.clock
    counts = {}
    for grain in range(run.grains):
        start = run.window_start(grain)
        if clock.cycle < start:
            await wait_cycles(clock, start - clock.cycle)
        values = [await read_counter(registers, "CountCandOverflow")]
        for quarter in range(1, STORM_QUARTERS + 1):
            end = start + quarter * run.period / STORM_QUARTERS
            if clock.cycle < end:
                await wait_cycles(clock, end - clock.cycle)
            values.append(await read_counter(registers, "CountCandOverflow"))
        counts[grain] = values
        run.log.info("%s: grain period %d: CountCandOverflow %s at its quarters", run.name,
                     grain, values)
    return counts


@cocotb.test()
async def perf_hit_storm(dut):
    """The top-size run with a candidate threshold that noise passes, long enough that the
    candidate queue stays full through whole grain periods and the ring writes at its share
    while the search traffic meets it at the memory port."""
    config = size_config(TOP_SIZE, search=True, cand_threshold=STORM_THRESHOLD,
                         link_sweep=STORM_LINK, link_time=STORM_LINK, link_width=STORM_LINK)
    plan = size_plan(config)
    run = Run(dut, config, plan, STORM_GRAINS, "storm")
    stream = PacketStream(beams=config.beams, channels=config.channels, span=config.span,
                          seed=SEED + 1)
    task = await run.start(stream)
    run.ring.start()
    reporter = cocotb.start_soon(run.report_each_window())
    quarters = cocotb.start_soon(overflow_per_quarter(run))
    drained = await run.finish(task)
    await reporter
    overflow_counts = await quarters

    # Read the ring to its end and the counters of the accounting
    registers = run.bench.registers
    run.ring.running = False
    await run.ring.drain()
    overflow = await read_counter(registers, "CountCandOverflow")
    written = {beam: await read_counter(registers, "CountCandidates", beam)
               for beam in range(config.beams)}
    descriptors = run.ring.descriptors
    normal = {beam: sum(1 for item in descriptors if item["type"] == DESCRIPTOR_NORMAL
                        and item["beam"] == beam) for beam in range(config.beams)}
    lost = sum(item["lost"] for item in descriptors if item["type"] == DESCRIPTOR_OVERFLOW)
    marks = sum(1 for item in descriptors if item["type"] == DESCRIPTOR_OVERFLOW)
    sequences = [item["sequence"] for item in descriptors]
    dut._log.info("storm: %d descriptors, %s normal per beam, %d overflow descriptors carrying "
                  "%d lost, CountCandOverflow %d, CountCandidates %s", len(descriptors), normal,
                  marks, lost, overflow, written)

    # Find the grain periods through which the queue stayed full, and the ring's beats in each
    share = run.period / RING_INTERVAL
    held = [grain for grain, values in overflow_counts.items()
            if all(later > earlier for earlier, later in zip(values, values[1:]))]
    slow = [(grain, run.ring_beats(grain)) for grain in held
            if run.ring_beats(grain) < RING_SHARE_FLOOR * share]
    dut._log.info("storm: queue held full through grain periods %s, ring beats %s against a "
                  "share of %.0f", held, [run.ring_beats(grain) for grain in held], share)

    # Measure the port in every grain period with traffic, because the work of the last grains
    # runs on past their own periods
    windows = run.traffic_windows()
    dut._log.info("storm: final figures of grain periods 0 to %d, the last with memory traffic",
                  windows[-1])
    over = run.over_allowance(windows)
    late = run.late_packets()
    input_lost = await run.input_loss()
    ring_problems = ring_share_problems(run.bench.memory, dut._log)

    # Check the port, the input and the accounting
    checks = (
        (drained, f"memory requests still run {TAIL_PERIODS} periods after the last grain's"),
        (len(held) >= STORM_HELD_PERIODS,
         f"the queue stayed full through {len(held)} grain periods, fewer than "
         f"{STORM_HELD_PERIODS}"),
        (not slow, f"grain periods (grain, ring beats) held full with the ring below "
                   f"{RING_SHARE_FLOOR:.0%} of its share of {share:.0f}: {slow}"),
        (not ring_problems, "; ".join(ring_problems)),
        (sequences == list(range(len(sequences))), "descriptor sequence numbers skip or repeat"),
        (lost == overflow,
         f"overflow descriptors carry {lost} lost candidates, CountCandOverflow is {overflow}"),
        (normal == written, f"normal descriptors per beam {normal}, CountCandidates {written}"),
        (not over, f"grain periods (grain, beam, beats) over {run.allowance:.0f} beats: {over}"),
        (not late, f"grains (grain, packets, worst cycles) with packets taken past their slot "
                   f"plus the reorder window: {late}"),
        (not input_lost, f"input lost (beam, counter, value, expected): {input_lost}"),
    )
    finish_case(run.problems(checks))


async def latency_case(dut, name, beams, channels, delay, seed, pulses):
    """Pulses in the last beam completing at every position of a grain that each level has.

    `pulses` holds (level, sweep, input sample that completes the boxcar). A pulse may merge
    with noise or miss the threshold, so the check is that the model's triggers reach every
    position of each level that the pulses cover. The design's records must match the model's,
    and each must leave within LATENCY_TARGET input intervals of the end of its completing
    sample.
    """
    config = dataclasses.replace(run_config(beams, channels, delay, seed, search=True),
                                 noise_shift=LATENCY_NOISE_SHIFT, link_sweep=LATENCY_LINK,
                                 link_time=LATENCY_LINK)
    plan = compute_plan(config.channels, config.delay, config.top_frequency,
                        config.bottom_frequency)
    shaped = [(level, Pulse(float(sweep), 1 << level, end, LATENCY_SNR))
              for level, sweep, end in pulses]
    levels = sorted({level for level, _, _ in pulses})
    beam = beams - 1
    last_end = max(pulse.end_time for _, pulse in shaped)
    grains = -(-last_end // GRAIN_SAMPLES) + LATENCY_TAIL_GRAINS
    for level, pulse in shaped:
        dut._log.info("%s: beam %d: level %d pulse at sweep %.0f, width %d, ending at sample %d",
                      name, beam, level, pulse.sweep, pulse.width, pulse.end_time)

    # Bring the block up, then model the run with the epoch that its items carry
    run = Run(dut, config, plan, grains, name)
    await run.configure()
    rng = np.random.default_rng(seed)
    power = pulse_power(config, [(beam, pulse) for _, pulse in shaped], rng,
                        grains * GRAIN_SAMPLES)
    stream = PacketStream(beams=beams, channels=channels, span=config.span, seed=seed,
                          power=power)
    dut._log.info("%s: running the model on %d grains", name, grains)
    model = Model(config, plan=plan, epoch=run.epoch)
    results = model.run([build_packet(packet.beam, packet.first_channel, packet.sequence,
                                      packet.power) for packet in stream.ordered(grains)])
    expected = results.triggers
    stream = PacketStream(beams=beams, channels=channels, span=config.span, seed=seed,
                          power=power)

    # Check that the model's triggers reach every position of each level
    dut._log.info("%s: the model expects %d triggers for %d pulses", name, len(expected),
                  len(pulses))
    assert all(trigger.beam == beam for trigger in expected), "a trigger in another beam"
    for level in levels:
        reached = {trigger.sample_time % GRAIN_SAMPLES for trigger in expected
                   if trigger.level == level}
        every = set(range((1 << level) - 1, GRAIN_SAMPLES, 1 << level))
        assert reached == every, \
            f"level {level} triggers complete at positions {sorted(reached)}, not at every one"

    # Send the grains at the input rate
    task = await run.send(stream)
    sender = run.sender
    final = sender.sample_end(expected[-1].sample_time) \
        + (LATENCY_TARGET + LATENCY_WATCH) * run.interval
    records = run.bench.triggers.records
    while run.bench.clock.cycle < final and len(records) < len(expected):
        await wait_cycles(run.bench.clock, run.period)
        run.bench.watchdog.progress(f"{name} waiting for triggers")
    await wait_cycles(run.bench.clock, LATENCY_WATCH * run.interval)
    assert await task, "reset cut the packet input short"

    # Report each delay and the worst per level
    found = []
    for record, want in zip(records, expected):
        delay_intervals = (record["cycle"] - sender.sample_end(want.sample_time)) / run.interval
        found.append((want.level, want.sample_time, delay_intervals))
        dut._log.info("%s: trigger level %d, sample %d (position %d): %.2f intervals", name,
                      want.level, want.sample_time, want.sample_time % GRAIN_SAMPLES,
                      delay_intervals)
    for level in levels:
        delays = [value for found_level, _, value in found if found_level == level]
        figure = f"{max(delays):.2f}" if delays else "no trigger"
        dut._log.info("%s: worst trigger latency at level %d: %s intervals (target %d)", name,
                      level, figure, LATENCY_TARGET)

    # Check the records, then each delay
    check_triggers(dut._log, expected, records)
    late = run.late_packets()
    assert not late, f"grains (grain, packets, worst cycles) with packets taken past their " \
        f"slot plus the reorder window: {late}"
    over = [(level, sample, round(value, 2)) for level, sample, value in found
            if value > LATENCY_TARGET]
    assert not over, f"triggers (level, sample, intervals) over {LATENCY_TARGET} intervals: {over}"


@cocotb.test()
async def perf_latency_top(dut):
    """Level-0 trigger latency at the top channel count and D. A level-1 or level-2 pulse needs
    a sweep above D, thousands of samples, so those levels run in perf_latency_levels."""
    await latency_case(dut, "latency top", *TOP_SIZE, LATENCY_SEED, TOP_PULSES)


@cocotb.test()
async def perf_latency_levels(dut):
    """Trigger latency at every level on the full build at the largest size that fits."""
    await latency_case(dut, "latency levels", *LEVELS_SIZE, LEVELS_SEED, LEVELS_PULSES)

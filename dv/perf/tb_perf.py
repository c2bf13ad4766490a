"""Top-size throughput run"""

import dataclasses
import os

import cocotb

from nspmodel.budget import (ALLOWANCE_BEATS, CYCLES_PER_GRAIN, LEVELS, TOP_BAND, TOP_CHANNELS,
                             TOP_DELAY, estimate, top_plan)
from nsptb.bench import Bench
from nsptb.bringup import bring_up, wait_applied
from nsptb.counters import read_counters
from nsptb.monitors import HostRingReader
from nsptb.packets import PacketStream
from nsptb.pacing import GRAIN_SAMPLES, PacedSender, by_grain, input_interval, wait_cycles
from nsptb.traffic import UNIT_PORTS, TrafficMonitor
from tb_datapath import DESCRIPTOR_BYTES, RING_BASE, RING_SLOTS, run_config

BEAMS = 2
CHANNELS = TOP_CHANNELS
DELAY = TOP_DELAY
SEED = 41
GRAINS = int(os.environ.get("NSP_PERF_GRAINS", "6"))
MEMORY = {"latency": 300, "share": 0.5}
INIT_LIMIT = 50_000_000
IDLE_LIMIT = 400_000
INGEST_COUNTERS = ("CountReceived", "CountFlaggedGap", "CountLate", "CountDuplicate")
TARGET_DIFFERENCE = 0.05
POLL_CYCLES = 1000
QUIET_CYCLES = 20_000
TAIL_PERIODS = 2


def plan_config():
    """The top-size settings on the estimator's band, with thresholds that no S/N reaches."""
    config = dataclasses.replace(run_config(BEAMS, CHANNELS, DELAY, SEED),
                                 top_frequency=TOP_BAND[0], bottom_frequency=TOP_BAND[1])
    return config, top_plan()


def difference(measured, estimated):
    return (measured - estimated) / estimated if estimated else float("inf")


class Report:
    """Figures of one beam and grain against the estimator for the same plan."""

    def __init__(self, log, monitor, result):
        self.log = log
        self.monitor = monitor
        self.result = result
        self.far_estimate = sum(result.far[level]["read"] + result.far[level]["write"]
                                for level in range(LEVELS))
        self.boxcar_estimate = result.search_beats - self.far_estimate
        self.rows = []

    def estimate_line(self):
        result = self.result
        self.log.info("estimate per beam and grain period: far %.0f beats, boxcar %.0f, search "
                      "%.0f, ring with a full queue %.0f, read requests %.0f", self.far_estimate,
                      self.boxcar_estimate, result.search_beats, result.ring_writes,
                      result.read_requests)

    def grain(self, grain):
        """Log the memory traffic of every beam for one grain and keep its differences."""
        monitor, result = self.monitor, self.result
        beats, requests = monitor.beats, monitor.requests
        for beam in range(BEAMS):
            figures = {(client, kind): monitor.total(beats, client, kind, beam, grain=grain)
                       for client in ("far", "boxcar", "cand") for kind in ("read", "write")}
            far = figures["far", "read"] + figures["far", "write"]
            boxcar = figures["boxcar", "read"] + figures["boxcar", "write"]
            ring = figures["cand", "write"]
            reads = monitor.total(requests, kind="read", beam=beam, grain=grain)
            self.log.info("grain %d beam %d: far %d reads and %d writes, boxcar %d reads and %d "
                          "writes, cand %d writes, %d beats of %d allowed, %d read requests",
                          grain, beam, figures["far", "read"], figures["far", "write"],
                          figures["boxcar", "read"], figures["boxcar", "write"], ring,
                          far + boxcar + ring, ALLOWANCE_BEATS, reads)
            for level in range(LEVELS):
                want_far = result.far[level]["read"] + result.far[level]["write"]
                want_boxcar = sum(part["read"] + part["write"]
                                  for part in result.boxcar[level].values())
                self.log.info("grain %d beam %d level %d: far %d beats (estimate %.0f), boxcar "
                              "%d (estimate %.0f)", grain, beam, level,
                              monitor.total(beats, "far", None, beam, level, grain), want_far,
                              monitor.total(beats, "boxcar", None, beam, level, grain),
                              want_boxcar)
            row = (grain, beam, difference(far, self.far_estimate),
                   difference(boxcar, self.boxcar_estimate),
                   difference(far + boxcar, result.search_beats),
                   difference(reads, result.read_requests))
            self.log.info("grain %d beam %d against the estimate: far %+.1f%%, boxcar %+.1f%%, "
                          "search %+.1f%%, read requests %+.1f%%", *row[:2],
                          *(100 * value for value in row[2:]))
            self.rows.append(row)

        # Log the units' busy cycles in the grain's period
        parts = []
        for unit in UNIT_PORTS:
            busy = monitor.busy.get((unit, grain), 0) / BEAMS
            parts.append(f"{unit} {busy:,.0f} ({100 * busy / CYCLES_PER_GRAIN:.0f}%)")
        self.log.info("grain period %d, busy cycles per beam against %d: %s", grain,
                      CYCLES_PER_GRAIN, ", ".join(parts))


async def report_each_grain(report, sender, period, grains):
    """Log each grain's figures one period after its own period has ended."""
    for grain in range(grains):
        end = sender.deadline(grain) - sender.interval + 2 * period
        if report.monitor.clock.cycle < end:
            await wait_cycles(report.monitor.clock, end - report.monitor.clock.cycle)
        report.grain(grain)


@cocotb.test()
async def top_size_throughput(dut):
    """Two beams of 4,096 channels, D = 4,096, three levels, with the input at the specified
    rate and the memory at 300-cycle latency and a 50% throttle."""
    config, plan = plan_config()
    interval = input_interval(BEAMS, CHANNELS)
    period = GRAIN_SAMPLES * interval
    dut._log.info("perf: %d beams, %d channels, D = %d, %d grains, interval %.1f cycles, grain "
                  "period %.0f cycles", BEAMS, CHANNELS, DELAY, GRAINS, interval, period)
    bench = Bench(dut, seed=SEED, idle_limit=IDLE_LIMIT, cycle_limit=200_000_000,
                  memory_options=MEMORY)
    ring = HostRingReader(bench.registers, bench.memory, bench.clock, RING_BASE, RING_SLOTS,
                          watchdog=bench.watchdog)

    # Find the probed ports before the long set-up
    monitor = TrafficMonitor(dut, bench.clock, period, 0, reduced=False)
    bench.start()
    await bench.reset()
    bench.watchdog.paused = True
    await bench.wait_init(poll=1024, limit=INIT_LIMIT)
    bench.watchdog.paused = False
    await ring.configure()
    bench.memory.add_client("ring", RING_BASE, RING_BASE + RING_SLOTS * DESCRIPTOR_BYTES)
    dut._log.info("perf: loading the plan and the registers")
    await bring_up(bench, config, plan)

    # Build the noise packets in global order
    stream = PacketStream(beams=BEAMS, channels=CHANNELS, span=config.span, seed=SEED)
    packets = stream.ordered(GRAINS)
    dut._log.info("perf: %d packets built", len(packets))

    # Count from the first grain's delivery interval on, and report each grain as it ends
    sender = PacedSender(bench.axis, bench.clock, dut._log, interval, bench.clock.cycle)
    monitor.start_cycle = sender.deadline(0) - interval
    monitor.start()
    report = Report(dut._log, monitor, estimate(plan))
    report.estimate_line()
    task = cocotb.start_soon(sender.run(by_grain(packets, config.span), stream, progress_grains=1))
    reporter = cocotb.start_soon(report_each_grain(report, sender, period, GRAINS))
    await wait_applied(bench, task)
    assert await task, "reset cut the packet input short"

    # Wait for the last grain's period, then until the memory requests stop
    end = sender.deadline(GRAINS - 1) - interval + period
    quiet = 0
    previous = None
    while bench.clock.cycle < end or quiet < QUIET_CYCLES:
        await wait_cycles(bench.clock, POLL_CYCLES)
        requests = sum(monitor.requests.values())
        quiet = quiet + POLL_CYCLES if requests == previous else 0
        previous = requests
        bench.watchdog.progress("perf tail")
        if bench.clock.cycle > end + TAIL_PERIODS * period:
            dut._log.warning("perf: requests still running %d periods after the last grain's",
                             TAIL_PERIODS)
            break
    last_request = bench.clock.cycle - quiet
    dut._log.info("perf: last memory request at cycle %d, %.2f grain periods after the last "
                  "grain's period began", last_request,
                  (last_request - (sender.deadline(GRAINS - 1) - interval)) / period)
    await reporter

    # Report every grain again with its final counts
    dut._log.info("perf: final figures per beam and grain")
    report.rows = []
    for grain in range(GRAINS):
        report.grain(grain)

    # Report the port totals, input loss and the largest differences
    for line in bench.memory.report():
        dut._log.info("memory port %s", line)
    counters = await read_counters(bench.registers, INGEST_COUNTERS, range(BEAMS))
    for beam, values in counters.items():
        dut._log.info("ingest beam %d: %s", beam, values)
    lost = any(values["CountFlaggedGap"] or values["CountLate"] or values["CountDuplicate"]
               for values in counters.values())
    dut._log.info("input: %d grains late %s, %d cycles with tvalid high and tready low, input "
                  "lost: %s", len(sender.late), sender.late, monitor.stalls,
                  "yes" if lost else "no")
    for name, column in (("far", 2), ("boxcar", 3), ("search", 4), ("read request", 5)):
        worst = max(report.rows, key=lambda row: abs(row[column]))
        dut._log.info("perf: largest %s difference %+.1f%% (grain %d beam %d), target %.0f%%",
                      name, 100 * worst[column], worst[0], worst[1], 100 * TARGET_DIFFERENCE)

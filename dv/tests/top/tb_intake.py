"""Front-end intake of packet spans at port peak"""

from collections import defaultdict

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from nspmodel.plan import compute_plan
from nsptb.bench import Bench
from nsptb.bringup import bring_up, wait_applied
from nsptb.clocking import value_of
from nsptb.counters import read_counter
from nsptb.packets import PacketStream
from nsptb.pacing import GRAIN_SAMPLES, input_interval
from tb_datapath import run_config

CHANNELS = 1024
DELAY = 128
GROUP_CHANNELS = 32
SCHEDULE_MARGIN = 1.3
BUFFER_DEPTH = 4096 // 32 * 32 // 2 + 4 * 32 // 8
DRAIN_LIMIT = 200_000
PROGRESS_CYCLES = 1000
LOSS_COUNTERS = ("CountFlaggedGap", "CountFlaggedReject", "CountDuplicate", "CountLate",
                 "CountCrcFail", "CountHeaderFail")

# Handshakes of the front end as (name, producer, consumer, valid, ready), paths below nsp_top
HANDSHAKES = (
    ("packet input", "sender", "ingest", "s_axis_tvalid_i", "s_axis_tready_o"),
    ("tiles", "ingest", "nsp_rfi", "u_rfi.in_valid_i", "u_rfi.in_ready_o"),
    ("span sums", "rfi collect", "rfi zero-DM", "u_rfi.u_zero_dm.in_valid_i",
     "u_rfi.u_zero_dm.in_ready_o"),
    ("cleaned samples", "nsp_rfi", "grain buffer", "u_ladder.in_valid_i", "u_ladder.in_ready_o"),
    ("buffered samples", "grain buffer", "ladder", "u_ladder.u_grain_buffer.out_valid_o",
     "u_ladder.u_grain_buffer.out_ready_i"),
    ("level items", "ladder", "nsp_fdmt_near", "u_ladder.out_valid_o", "u_ladder.out_ready_i"),
)


def handle(dut, path):
    node = dut
    for name in path.split("."):
        node = getattr(node, name)
    return node


class IntakeMonitor:
    """Counts the working, blocked and starved cycles of every front-end handshake, the cycles
    in which ingest refused a beat with and without a free packet buffer, and the grain
    buffer's peak fill."""

    def __init__(self, dut, clock):
        self.dut = dut
        self.clock = clock
        self.handles = [(handle(dut, valid), handle(dut, ready))
                        for _, _, _, valid, ready in HANDSHAKES]
        self.free_buffers = dut.u_ingest.free_q
        self.fill = dut.u_ladder.u_grain_buffer.fill_q
        self.cycles = defaultdict(int)
        self.accepted = []
        self.refused = defaultdict(int)
        self.ladder_beats = 0
        self.peak_fill = 0
        self.counting = True

    def start(self):
        cocotb.start_soon(self._run())

    async def _run(self):
        while self.counting:
            await FallingEdge(self.clock.clk)
            await ReadOnly()
            if self.clock.in_reset:
                continue
            for index, (valid, ready) in enumerate(self.handles):
                if not value_of(valid):
                    state = "starved"
                elif value_of(ready):
                    state = "working"
                else:
                    state = "blocked"
                self.cycles[(index, state)] += 1
            input_valid, input_ready = self.handles[0]
            if value_of(input_valid):
                if value_of(input_ready):
                    self.accepted.append(self.clock.cycle)
                else:
                    self.refused["free buffer" if value_of(self.free_buffers)
                                 else "no free buffer"] += 1
            ladder_valid, ladder_ready = self.handles[3]
            if value_of(ladder_valid) and value_of(ladder_ready):
                self.ladder_beats += 1
            self.peak_fill = max(self.peak_fill, value_of(self.fill) or 0)

    def report(self, log):
        for index, (name, producer, consumer, _, _) in enumerate(HANDSHAKES):
            working, blocked, starved = (self.cycles[(index, state)]
                                         for state in ("working", "blocked", "starved"))
            log.info("%s (%s to %s): working %d, %s blocked %d, %s starved %d cycles", name,
                     producer, consumer, working, producer, blocked, consumer, starved)


async def send_at_peak(bench, packets):
    """Hold tvalid high from the first beat of the first packet to the last beat of the last,
    with no idle cycle between packets."""
    axis = bench.axis
    beats = [beat for packet in packets for beat in packet.beats()]
    await FallingEdge(bench.clock.clk)
    for index, (data, last) in enumerate(beats):
        axis.valid.value = 1
        axis.data.value = data
        axis.last.value = int(last)
        while True:
            await ReadOnly()
            taken = value_of(axis.ready)
            await FallingEdge(bench.clock.clk)
            if taken:
                break
        if index % PROGRESS_CYCLES == PROGRESS_CYCLES - 1:
            bench.watchdog.progress("input beat")
    axis.valid.value = 0
    axis.last.value = 0


async def run_intake(dut, beams, span, seed, channels=CHANNELS, spans=1):
    """Send spans of every beam back to back at port peak and check the intake."""
    config = run_config(beams, channels, DELAY, seed=seed)
    config.span = span
    plan = compute_plan(config.channels, config.delay, config.top_frequency,
                        config.bottom_frequency)
    bench = Bench(dut, seed=seed, cycle_limit=3_000_000)
    bench.start()
    await bench.reset()
    await bench.wait_init()
    await bring_up(bench, config, plan)
    stream = PacketStream(beams=beams, channels=channels, span=span, seed=seed)
    packets = stream.ordered(spans)
    span_beats = sum(len(packet.beats()) for packet in packets)

    # Take the schedule's rate at this size from the input interval of the bench
    schedule_cycles = spans * span // GRAIN_SAMPLES * input_interval(beams, channels)
    required = SCHEDULE_MARGIN * span_beats / schedule_cycles
    dut._log.info("%d beams of %d channels, %d packets, %d beats in %s, schedule %.0f cycles, "
                  "required intake %.4f beats a cycle", beams, channels, len(packets), span_beats,
                  "one span" if spans == 1 else f"{spans} spans", schedule_cycles, required)

    monitor = IntakeMonitor(dut, bench.clock)
    monitor.start()
    await send_at_peak(bench, packets)
    await wait_applied(bench)

    # Wait for every cleaned beat of the span to reach the grain buffer
    expected_beats = spans * beams * span // GRAIN_SAMPLES * (1 + channels // GROUP_CHANNELS
                                                              * GRAIN_SAMPLES)
    waited = 0
    while monitor.ladder_beats < expected_beats and waited < DRAIN_LIMIT:
        await bench.clock.cycles(PROGRESS_CYCLES)
        waited += PROGRESS_CYCLES
        bench.watchdog.progress("front end drain")
    monitor.counting = False
    first, last = monitor.accepted[0], monitor.accepted[-1]
    rate = len(monitor.accepted) / (last - first + 1)
    dut._log.info("%d beats taken in %d cycles, %.4f beats a cycle against %.4f",
                  len(monitor.accepted), last - first + 1, rate, required)
    dut._log.info("%d cleaned beats reached the grain buffer, peak fill %d of %d words",
                  monitor.ladder_beats, monitor.peak_fill, BUFFER_DEPTH)
    dut._log.info("tready low with a free packet buffer in %d cycles, without one in %d",
                  monitor.refused["free buffer"], monitor.refused["no free buffer"])
    monitor.report(dut._log)

    problems = []
    if len(monitor.accepted) != span_beats:
        problems.append(f"{len(monitor.accepted)} input beats taken, expected {span_beats}")
    if rate < required:
        problems.append(f"intake {rate:.4f} beats a cycle, below {required:.4f}")
    if monitor.ladder_beats != expected_beats:
        problems.append(f"{monitor.ladder_beats} cleaned beats reached the grain buffer, "
                        f"expected {expected_beats}")
    if monitor.peak_fill >= BUFFER_DEPTH:
        problems.append("the grain buffer filled, so the case does not test the front end alone")
    for beam in range(beams):
        for name in LOSS_COUNTERS:
            value = await read_counter(bench.registers, name, beam)
            if value:
                problems.append(f"beam {beam} {name} is {value}")
    for problem in problems:
        dut._log.error("%s", problem)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


@cocotb.test()
async def span_at_port_peak(dut):
    """One span of 8 samples of four beams sent back to back at port peak: the intake rate
    must reach 1.3 times the input schedule's rate, and no packet may be dropped while the
    grain buffer has room."""
    await run_intake(dut, beams=4, span=8, seed=91)


@cocotb.test()
async def span_of_32_at_port_peak(dut):
    """The same with a span of 32 samples of two beams, whose grains of one channel group
    follow one another through nsp_rfi."""
    await run_intake(dut, beams=2, span=32, seed=92)


@cocotb.test()
async def many_beams_at_port_peak(dut):
    """The same with four spans of 8 samples of four beams of 256 channels, so that every
    beam's grain has eight channel groups, as in a mode of many beams of few channels."""
    await run_intake(dut, beams=4, span=8, seed=93, channels=256, spans=4)

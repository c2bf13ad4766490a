"""Faulted runs at the top level"""

import cocotb
import numpy as np

from nspmodel import Model
from nspmodel.dedisperse import Pulse, inject
from nspmodel.plan import compute_plan
from nsptb.bench import Bench
from nsptb.bringup import DATA_BASE, beam_stride, bring_up, frame_packet
from nsptb.faultmemory import FaultMemory
from nsptb.invariants import check_run, delivered_samples
from nsptb.monitors import HostRingReader, RowStreamMonitor
from nsptb.outputs import descriptor_differences, fields_of, trigger_differences
from nsptb.packets import PacketStream
from tb_datapath import BAND, NOISE_MEAN, NOISE_SIGMA, expected_items, run_config

CHANNELS = 64
DELAY = 64
BEAMS = 2
HEALTHY = 0
FAULTED = 1
GRAIN_SAMPLES = 8
LARGEST_SWEEP = 4 * DELAY
REJOIN_BOUND = LARGEST_SWEEP + 64
RING_BASE = 0x0080_0000
RING_SLOTS = 256
DESCRIPTOR_BYTES = 64
PROGRESS_CYCLES = 20_000
DRAIN_CYCLES = 3000
STATE_POLL = 200
STATE_LIMIT = 40_000
QUARANTINE = 3
PULSE_SNR = 20.0
HEALTHY_PULSE = Pulse(100.0, 4, 150, PULSE_SNR)


class FaultRun:
    """Two beams of 64 channels at D = 64, beam 1 faulted and beam 0 healthy.

    The input is generated span by span, so that the faulted beam's test pulse can be placed
    after a rejoin that only the run decides. Beam 0 carries a pulse of its own, so that its
    candidates and triggers are not empty."""

    def __init__(self, dut, seed, grains, channels=CHANNELS, delay=DELAY, search=True):
        self.dut = dut
        self.log = dut._log
        self.seed = seed
        self.grains = grains
        self.channels = channels
        self.config = run_config(BEAMS, channels, delay, seed, search=search)
        self.plan = compute_plan(channels, delay, *BAND)
        self.rng = np.random.default_rng(seed)
        self.sigma_units = self.rng.normal(0.0, 1.0, size=(BEAMS, channels, grains * GRAIN_SAMPLES))
        if search:
            self.add_pulse(HEALTHY, HEALTHY_PULSE)
        self.stream = None
        self.packets = []
        self.sent = 0
        self.bench = None
        self.monitor = None
        self.ring = None
        self.epoch = None

    def add_pulse(self, beam, pulse):
        samples = self.grains * GRAIN_SAMPLES
        _, profile = inject(np.random.default_rng(self.seed + beam), self.channels, samples,
                            pulse, *BAND)
        self.sigma_units[beam] += profile
        self.log.info("beam %d: pulse at sweep %.0f, width %d, ending at sample %d", beam,
                      pulse.sweep, pulse.width, pulse.end_time)

    def power(self):
        power = np.round(NOISE_MEAN + NOISE_SIGMA * self.sigma_units)
        return np.clip(power, 0, 65535).astype(np.uint16)

    async def start(self, registers=None, after_init=None, frame_grains=None, bring=None):
        """Reset, initialize, configure the ring and the beams, and write the fault limits.
        after_init runs once initialization is done, before any register is written, and
        bring replaces the usual bring-up and returns the run's epoch."""
        self.bench = Bench(self.dut, seed=self.seed, cycle_limit=3_000_000)
        self.bench.memory = FaultMemory(self.dut, self.bench.clock, self.bench.watchdog,
                                        seed=self.seed + 2, max_burst_beats=16,
                                        unique_read_ids=True, write_ids=(0, 1, 2))
        self.monitor = RowStreamMonitor(self.dut, self.bench.clock, self.bench.watchdog)
        self.ring = HostRingReader(self.bench.registers, self.bench.memory, self.bench.clock,
                                   RING_BASE, RING_SLOTS, watchdog=self.bench.watchdog)
        self.bench.start()
        self.monitor.start()
        await self.bench.reset()
        await self.bench.wait_init()
        if after_init is not None:
            await after_init(self.bench)
        await self.ring.configure()
        self.bench.memory.add_client("ring", RING_BASE, RING_BASE + RING_SLOTS * DESCRIPTOR_BYTES)
        for name, value in (registers or {}).items():
            await self.bench.registers.write(name, value)
        if bring is None:
            self.epoch = await bring_up(self.bench, self.config, self.plan, frame_grains)
        else:
            self.epoch = await bring(self)
        cocotb.start_soon(self._progress())

    async def _progress(self):
        while True:
            await self.bench.clock.cycles(PROGRESS_CYCLES)
            self.log.info("cycle %d: %d of %d grains sent, %d row-stream items, %d triggers",
                          self.bench.clock.cycle, self.sent, self.grains,
                          len(self.monitor.items), len(self.bench.triggers.records))

    def region(self, beam):
        stride = beam_stride(self.plan)
        low = DATA_BASE + beam * stride
        return low, low + stride

    async def send_until(self, grain, lose=()):
        """Send every span up to grain - 1. lose holds the (beam, grain) spans left out."""
        if self.stream is None:
            self.stream = PacketStream(beams=BEAMS, channels=self.channels, span=self.config.span,
                                       seed=self.seed, power=self.power())
        self.stream.power = self.power()
        packets = self.stream.ordered(grain - self.sent)
        kept = []
        for packet in packets:
            if (packet.beam, packet.sequence) in lose:
                packet.faults.append("lost")
                continue
            kept.append(packet)
        self.packets += packets
        self.sent = grain
        assert await self.bench.axis.send(kept, self.stream), "reset cut the packet input short"
        self.log.info("grains up to %d sent at cycle %d", grain - 1, self.bench.clock.cycle)
        return kept

    def good_packets(self):
        return [packet for packet in self.packets if "lost" not in packet.faults]

    async def beam_state(self, beam):
        await self.bench.registers.write("BEAM_SELECT", beam)
        return await self.bench.registers.read("BEAM_STATE")

    async def wait_state(self, beam, state, what):
        """Poll BEAM_STATE until the beam shows state, and return the cycle it was seen."""
        start = self.bench.clock.cycle
        while await self.beam_state(beam) != state:
            assert self.bench.clock.cycle - start < STATE_LIMIT, \
                f"beam {beam} not in state {state} {STATE_LIMIT} cycles after {what}"
            await self.bench.clock.cycles(STATE_POLL)
        self.log.info("beam %d in state %d at cycle %d, after %s", beam, state,
                      self.bench.clock.cycle, what)
        return self.bench.clock.cycle

    def rejoin_pulse(self, rejoin):
        """A pulse at the largest searched sweep, wholly after the rejoin's prime start, so that
        it ends as early as eligibility allows."""
        sweep = float(LARGEST_SWEEP - 4)
        width = 16
        return Pulse(sweep, width, rejoin * GRAIN_SAMPLES + int(sweep) + width + 3, PULSE_SNR)

    def model(self, changes=None):
        packets = [[word for word, _ in packet.beats()] for packet in self.good_packets()]
        return Model(self.config, plan=self.plan, epoch=self.epoch,
                     state_changes=changes).run(packets)

    async def finish(self, expected):
        """Wait for every expected item, drain the ring and return the observed items."""
        count = len(expected)
        await self.bench.watchdog.wait_for(lambda: len(self.monitor.items) >= count and
                                           not self._partial(), f"{count} row-stream items")
        await self.bench.clock.cycles(DRAIN_CYCLES)
        await self.ring.drain()
        self.log.info("%d items, %d descriptors, %d triggers at cycle %d", len(self.monitor.items),
                      len(self.ring.descriptors), len(self.bench.triggers.records),
                      self.bench.clock.cycle)
        for line in self.bench.memory.report():
            self.log.info("memory %s", line)
        return self.monitor.items

    def _partial(self):
        items = self.monitor.items
        return bool(items) and items[-1]["rows"] and not items[-1]["rows"][-1]["last"]

    def tiles(self):
        """Tiles released per beam, with the bring-up's frame packet on beam 0."""
        tiles = {beam: self.sent * self.config.groups for beam in range(BEAMS)}
        tiles[0] += 1
        return tiles

    async def invariants(self, items, injected, ignore=(), lost=None):
        delivered = delivered_samples(self.good_packets() + [frame_packet()])
        problems, _, entries = await check_run(self.bench, self.config, items, self.tiles(),
                                               delivered, injected, ignore, lost)
        return problems, entries


def normal_of(descriptors, beams):
    """Normal descriptors of the given beams, in ring order."""
    kept = []
    for descriptor in descriptors:
        fields = fields_of(descriptor)
        if fields["type"] == 0 and fields["beam"] in beams:
            kept.append(descriptor)
    return kept


def compare_outputs(run, results, beams):
    """Candidates and triggers of the given beams against a model's results, S/N within its
    contract and every other field exactly. Sequence numbers are left out, because they count
    every beam's candidates."""
    problems = []
    want = normal_of(results.descriptors, beams)
    got = normal_of(run.ring.descriptors, beams)
    for index, (model, ring) in enumerate(zip(want, got)):
        differences = descriptor_differences(model, ring, skip=("sequence",))
        if differences:
            problems.append(f"candidate {index} of beams {sorted(beams)}: "
                            f"{', '.join(differences)}")
    if len(want) != len(got):
        problems.append(f"{len(got)} candidates of beams {sorted(beams)}, model {len(want)}")
    want_triggers = [record for record in results.triggers if record.beam in beams]
    got_triggers = [record for record in run.bench.triggers.records if record["beam"] in beams]
    for index, (model, port) in enumerate(zip(want_triggers, got_triggers)):
        differences = trigger_differences(model, port)
        if differences:
            problems.append(f"trigger {index} of beams {sorted(beams)}: "
                            f"{', '.join(differences)}")
    if len(want_triggers) != len(got_triggers):
        problems.append(f"{len(got_triggers)} triggers of beams {sorted(beams)}, model "
                        f"{len(want_triggers)}")
    run.log.info("beams %s: %d candidates and %d triggers, model %d and %d", sorted(beams),
                 len(got), len(got_triggers), len(want), len(want_triggers))
    return problems


def rejoin_delay(run, rejoin, beam=FAULTED):
    """Input samples from the rejoin's prime start to the first trigger of the beam after it."""
    start = rejoin * GRAIN_SAMPLES
    after = [record for record in run.bench.triggers.records
             if record["beam"] == beam and record["sample_time"] >= start]
    if not after:
        return None
    return after[0]["sample_time"] - start


def finish_checks(run, problems):
    for problem in problems:
        run.log.error("%s", problem)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


def items_of(results):
    return expected_items(results.row_beats)

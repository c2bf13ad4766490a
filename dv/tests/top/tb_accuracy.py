"""Reported S/N against the floating-point reference"""

import cocotb
import numpy as np

from nspmodel import Config, Model
from nspmodel.dedisperse import Pulse, inject, search, subtract_zero_dm
from nspmodel.packets import packet_stream
from nspmodel.plan import compute_plan
from nsptb.bench import Bench
from nsptb.bringup import bring_up, wait_applied
from nsptb.monitors import HostRingReader
from nsptb.packets import PacketStream

BAND = (1450.0, 1150.0)
CHANNELS = 256
DELAY = 64
GRAINS = 100
END_TIME = 560
SEARCH_FROM = END_TIME - 64
TOLERANCE = 0.05
NOISE_MEAN = 2000.0
NOISE_SIGMA = 50.0
RING_BASE = 0x0080_0000
RING_SLOTS = 256
DESCRIPTOR_BYTES = 64
SNR_OFFSET = 8
BEAM_OFFSET = 6
SNR_SCALE = 64.0
DRAIN_CYCLES = 5000

# One pulse per beam as (sweep, width, S/N), covering every level's sweep range
SWEEPS = {
    "low_snr": [(20, 1, 10.0), (40, 8, 10.0), (100, 4, 12.0), (200, 16, 10.0)],
    "high_snr": [(60, 2, 30.0), (90, 32, 25.0), (150, 8, 50.0), (240, 4, 40.0)],
}


def sweep_config(beams):
    """Settings of the model's accuracy check, with slow channel statistics, because a
    shift of 4 costs 4 to 7% of S/N at this size."""
    return Config(beams=beams, channels=CHANNELS, delay=DELAY, span=8, clip_threshold=96,
                  mean_shift=8, spread_shift=8, spread_low=0, spread_high=65535,
                  excision_limit=8, mask_hold=0, cand_threshold=7 * 64,
                  trigger_threshold=9 * 64, min_count=CHANNELS // 2, link_sweep=16,
                  link_time=32, link_width=3, noise_var_seed=256 << 16, noise_mean_seed=0,
                  noise_shift=10, top_frequency=BAND[0], bottom_frequency=BAND[1])


def sweep_input(name, seed=7):
    """Return the configuration, the powers [beam, channel, sample] and the pulses."""
    cases = SWEEPS[name]
    config = sweep_config(len(cases))
    rng = np.random.default_rng(seed)
    power = np.zeros((len(cases), CHANNELS, GRAINS * 8), dtype=np.int64)
    pulses = []
    for beam, (sweep, width, snr) in enumerate(cases):
        pulse = Pulse(sweep=sweep, width=width, end_time=END_TIME, snr=snr)
        power[beam], _ = inject(rng, CHANNELS, GRAINS * 8, pulse, *BAND, mean=NOISE_MEAN,
                                sigma=NOISE_SIGMA)
        pulses.append(pulse)
    return config, power, pulses


def references(power):
    """Best floating-point detection of each beam after zero-DM, near the pulse."""
    found = []
    for beam_power in power:
        weights = np.ones(beam_power.shape)
        data = subtract_zero_dm((beam_power - NOISE_MEAN) / NOISE_SIGMA, weights)
        found.append(max(search(data, weights, DELAY, *BAND, first_time=SEARCH_FROM),
                         key=lambda detection: detection.snr))
    return found


def compare(pulses, reference, reported, log):
    """Return a line per pulse whose reported S/N misses the reference by more than 5%."""
    misses = []
    for beam, (pulse, detection) in enumerate(zip(pulses, reference)):
        snr = reported.get(beam)
        error = (snr / detection.snr - 1) if snr else -1.0
        line = (f"beam {beam}: sweep {pulse.sweep}, width {pulse.width}, injected S/N "
                f"{pulse.snr:.0f}, reference {detection.snr:.2f} at level {detection.level}, "
                f"reported {snr or 0:.2f}, error {100 * error:+.1f}%")
        log(line)
        if abs(error) > TOLERANCE:
            misses.append(line)
    return misses


def model_snr(config, power):
    """Highest candidate S/N of each beam in the reference model."""
    results = Model(config).run(packet_stream(config, power))
    best = {}
    for candidate in results.candidates:
        best[candidate.beam] = max(best.get(candidate.beam, 0.0), candidate.snr / SNR_SCALE)
    return best


def descriptor_snr(descriptors):
    """Highest S/N of each beam in normal host-ring descriptors."""
    best = {}
    for descriptor in descriptors:
        raw = descriptor["raw"].to_bytes(DESCRIPTOR_BYTES, "little")
        if raw[4] != 0:
            continue
        beam = int.from_bytes(raw[BEAM_OFFSET:BEAM_OFFSET + 2], "little")
        snr = int.from_bytes(raw[SNR_OFFSET:SNR_OFFSET + 2], "little") / SNR_SCALE
        best[beam] = max(best.get(beam, 0.0), snr)
    return best


async def block_sweep(dut, name):
    """Send one sweep through the block and compare the ring's S/N with the reference."""
    config, power, pulses = sweep_input(name)
    plan = compute_plan(config.channels, config.delay, config.top_frequency,
                        config.bottom_frequency)
    bench = Bench(dut, seed=61, cycle_limit=200_000_000, idle_limit=200_000)
    ring = HostRingReader(bench.registers, bench.memory, bench.clock, RING_BASE, RING_SLOTS,
                          watchdog=bench.watchdog)
    bench.start()
    await bench.reset()
    await bench.wait_init()
    await ring.configure()
    bench.memory.add_client("ring", RING_BASE, RING_BASE + RING_SLOTS * DESCRIPTOR_BYTES)
    await bring_up(bench, config, plan)
    stream = PacketStream(beams=config.beams, channels=CHANNELS, span=8, seed=61,
                          power=power.astype(np.uint16))
    packets = stream.ordered(GRAINS)
    sender = cocotb.start_soon(bench.axis.send(packets, stream))
    await wait_applied(bench, sender)
    ring.start()
    for round_index in range(0, GRAINS, 10):
        await bench.watchdog.wait_for(
            lambda: len(bench.axis.packets) >= (round_index + 10) * config.beams * config.groups
            or sender.done(), f"packets of round {round_index + 10}")
        dut._log.info("%d of %d packets sent", len(bench.axis.packets), len(packets))
    assert await sender, "reset cut the packet input short"
    await bench.clock.cycles(DRAIN_CYCLES)
    ring.running = False
    await ring.drain()
    misses = compare(pulses, references(power), descriptor_snr(ring.descriptors), dut._log.info)
    assert not misses, f"{len(misses)} pulses beyond 5%, first: {misses[0]}"


@cocotb.test()
async def low_snr(dut):
    await block_sweep(dut, "low_snr")


@cocotb.test()
async def high_snr(dut):
    await block_sweep(dut, "high_snr")

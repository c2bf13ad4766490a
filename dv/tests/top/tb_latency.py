"""Trigger latency on the input schedule"""

import dataclasses

import cocotb
import numpy as np

from nspmodel import Model
from nspmodel.dedisperse import Pulse
from nspmodel.packets import build_packet
from nspmodel.plan import compute_plan
from nsptb.bench import Bench
from nsptb.bringup import bring_up, wait_applied
from nsptb.monitors import HostRingReader
from nsptb.packets import PacketStream
from nsptb.pacing import GRAIN_SAMPLES, ScheduledSender, input_interval, wait_cycles
from tb_datapath import DESCRIPTOR_BYTES, RING_BASE, RING_SLOTS, check_triggers, pulse_power, \
    run_config

BEAMS = 2
CHANNELS = 64
SHORT_WINDOW_CHANNELS = 256
DELAY = 64
LEVELS = 3
GROUP_CHANNELS = 32
SEED = 32
PULSE_SNR = 24.0
LATENCY_TARGET = 16
MEMORY = {"latency": 300, "share": 0.5}

# The boxcar's noise estimate follows each item with a weight of 2^-NOISE_SHIFT. A slow estimate
# keeps one pulse from lowering the S/N of the next pulse on nearby rows. Short linking lengths
# keep pulses two grains apart in separate clusters.
NOISE_SHIFT = 12
LINK_SWEEP = 4
LINK_TIME = 4

# Pulses of one level sample in the last beam, two grains apart and in time order, so that no
# trigger is held off by an earlier one: level, sweep and the input sample that completes the
# boxcar. With this seed the model's triggers complete at every position of a grain that each
# level has, and the test checks that they still do.
PULSES = ((0, 12, 16), (0, 32, 34), (0, 52, 52), (0, 12, 67), (0, 32, 85), (1, 90, 97),
          (0, 52, 117), (1, 100, 131), (1, 90, 149), (2, 156, 159), (0, 12, 182), (1, 100, 205),
          (0, 32, 216), (2, 200, 231))
PULSE_BEAM = BEAMS - 1

# At 256 channels the same pulses run with a seed of their own
SHORT_WINDOW_SEED = 41
SHORT_WINDOW_PULSES = PULSES

# Grains after the last pulse for its trigger to leave, and intervals to watch past the target
TAIL_GRAINS = 3
WATCH_INTERVALS = 4


def latency_pulses(table=PULSES):
    return [(level, Pulse(float(sweep), 1 << level, end, PULSE_SNR))
            for level, sweep, end in table]


def level_positions(level):
    """Positions in a grain where a level sample ends."""
    return set(range((1 << level) - 1, GRAIN_SAMPLES, 1 << level))


def latencies(records, expected, sender):
    """Return (level, sample time, intervals) for every observed record that the model expects."""
    found = []
    for record, want in zip(records, expected):
        delay = (record["cycle"] - sender.sample_end(want.sample_time)) / sender.interval
        found.append((want.level, want.sample_time, delay))
    return found


async def run_latency(dut, channels, seed, table, use_window):
    """Pulses completing at every position of a grain at three levels in the last beam, with
    every packet sent by the input schedule and the memory at 300-cycle latency and a 50%
    throttle. With `use_window` each trailer is offered at its deadline, otherwise at the end of
    its slot."""
    config = dataclasses.replace(run_config(BEAMS, channels, DELAY, seed, search=True),
                                 noise_shift=NOISE_SHIFT, link_sweep=LINK_SWEEP,
                                 link_time=LINK_TIME)
    plan = compute_plan(config.channels, config.delay, config.top_frequency,
                        config.bottom_frequency)
    pulses = latency_pulses(table)
    last_end = max(pulse.end_time for _, pulse in pulses)
    grains = -(-last_end // GRAIN_SAMPLES) + TAIL_GRAINS
    for level, pulse in pulses:
        dut._log.info("beam %d: level %d pulse at sweep %.0f, width %d, ending at sample %d",
                      PULSE_BEAM, level, pulse.sweep, pulse.width, pulse.end_time)

    # Build the input in global order
    rng = np.random.default_rng(seed)
    power = pulse_power(config, [(PULSE_BEAM, pulse) for _, pulse in pulses], rng,
                        grains * GRAIN_SAMPLES)
    stream = PacketStream(beams=BEAMS, channels=channels, span=config.span, seed=seed,
                          power=power)
    packets = stream.ordered(grains)
    interval = input_interval(BEAMS, channels)
    bench = Bench(dut, seed=seed, cycle_limit=int((grains + 40) * GRAIN_SAMPLES * interval)
                  + 400_000, memory_options=MEMORY)
    ring = HostRingReader(bench.registers, bench.memory, bench.clock, RING_BASE, RING_SLOTS,
                          watchdog=bench.watchdog)
    bench.start()
    await bench.reset()
    await bench.wait_init()
    await ring.configure()
    bench.memory.add_client("ring", RING_BASE, RING_BASE + RING_SLOTS * DESCRIPTOR_BYTES)
    epoch = await bring_up(bench, config, plan)

    # Model the run
    model = Model(config, plan=plan, epoch=epoch)
    results = model.run([build_packet(packet.beam, packet.first_channel, packet.sequence,
                                      packet.power) for packet in packets])
    expected = results.triggers
    dut._log.info("%d grains of %d beams of %d channels, interval %.1f cycles, model expects %d "
                  "triggers", grains, BEAMS, channels, interval, len(expected))

    # Check that every pulse gives one trigger in its beam
    assert len(expected) == len(pulses), \
        f"the model raises {len(expected)} triggers for {len(pulses)} pulses"
    assert all(trigger.beam == PULSE_BEAM for trigger in expected), "a trigger in another beam"
    assert [trigger.level for trigger in expected] == [level for level, _ in pulses], \
        "the model's triggers are not one per pulse in pulse order"
    for level in range(LEVELS):
        reached = {trigger.sample_time % GRAIN_SAMPLES for trigger in expected
                   if trigger.level == level}
        assert reached == level_positions(level), \
            f"level {level} triggers complete at positions {sorted(reached)}, not at every one"

    # Send every packet by the input schedule
    packets_per_span = BEAMS * channels // GROUP_CHANNELS
    sender = ScheduledSender(bench.axis, bench.clock, dut._log, interval, bench.clock.cycle,
                             packets_per_span, config.span, use_window)
    dut._log.info("schedule slot %.1f cycles, reorder window %.0f cycles (%.2f intervals)",
                  sender.slot, sender.window, sender.window / interval)
    task = cocotb.start_soon(sender.run(packets, stream, progress_spans=4))
    await wait_applied(bench, task)
    assert await task, "reset cut the packet input short"
    dut._log.info("all %d grains sent by cycle %d, %d packets past their deadline", grains,
                  bench.clock.cycle, len(sender.late()))

    # Wait past the target for the last expected trigger
    final = sender.sample_end(expected[-1].sample_time) \
        + (LATENCY_TARGET + WATCH_INTERVALS) * interval
    while bench.clock.cycle < final and len(bench.triggers.records) < len(expected):
        await wait_cycles(bench.clock, GRAIN_SAMPLES * interval)
    await wait_cycles(bench.clock, WATCH_INTERVALS * interval)
    await ring.drain()

    # Report each delay and the worst per level
    found = latencies(bench.triggers.records, expected, sender)
    for level, sample, delay in found:
        dut._log.info("trigger level %d, sample %d (position %d): %.2f intervals", level, sample,
                      sample % GRAIN_SAMPLES, delay)
    worst = {}
    for level, _, delay in found:
        worst[level] = max(worst.get(level, delay), delay)
    for level in range(LEVELS):
        figure = f"{worst[level]:.2f}" if level in worst else "no trigger"
        dut._log.info("worst trigger latency at level %d: %s intervals (target %d)", level,
                      figure, LATENCY_TARGET)
    for line in bench.memory.report():
        dut._log.info("memory %s", line)

    # Check the records, then each delay
    check_triggers(dut._log, expected, bench.triggers.records)
    late = sender.late()
    assert not late, f"packets (index, cycles) taken past their slot plus the window: {late}"
    over = [(level, sample, round(delay, 2)) for level, sample, delay in found
            if delay > LATENCY_TARGET]
    assert not over, f"triggers (level, sample, intervals) over {LATENCY_TARGET} intervals: {over}"


@cocotb.test()
async def latency_every_position(dut):
    """Two beams of 64 channels with every packet at the end of its slot. The reorder window
    lasts four input intervals here against 0.002 at the top size, so a sender that used it
    would add delivery time that no mode has."""
    await run_latency(dut, CHANNELS, SEED, PULSES, use_window=False)


@cocotb.test()
async def latency_short_window(dut):
    """Two beams of 256 channels with every packet at its deadline, where the reorder window
    lasts one input interval."""
    await run_latency(dut, SHORT_WINDOW_CHANNELS, SHORT_WINDOW_SEED, SHORT_WINDOW_PULSES,
                      use_window=True)

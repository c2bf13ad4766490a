"""Candidate and trigger drops in the error log"""

import cocotb
import numpy as np

from nspmodel.dedisperse import Pulse, inject
from nsptb.counters import read_counter
from nsptb.invariants import close_log, drain_log
from tb_census import as_power, finish, noise_power
from tb_datapath import BAND, GRAIN_SAMPLES
from tb_e2e import Run, search_config

ROUNDS = 24
RING_SLOTS = 2
PULSES = 20
PULSE_SPACING = 9
FIRST_END = 24
WIDTHS = (1, 2, 4)
CHANNEL_SIGMAS = (3.0, 4.0, 5.0)
RELEASE_CYCLES = 2000
OVERFLOW_KINDS = ("ErrCandOverflow", "ErrTriggerOverflow")


def pulse_train(config, beam):
    """Level-0 pulses of widths 1, 2 and 4 at 3 to 5 sigmas in every channel."""
    pulses = []
    for index in range(PULSES):
        width = WIDTHS[index % len(WIDTHS)]
        sigmas = CHANNEL_SIGMAS[(index + beam) % len(CHANNEL_SIGMAS)]
        sweep = float(20 + (7 * index + 5 * beam) % 40)
        end_time = FIRST_END + PULSE_SPACING * index
        pulses.append(Pulse(sweep, width, end_time, sigmas * np.sqrt(config.channels * width)))
    return pulses


@cocotb.test()
async def overflow_events_logged(dut):
    """Two beams of 64 channels, D = 64, twenty level-0 pulses per beam, a ring of two slots
    that the host does not read and trig_ready_i held low, so both the candidate queue and the
    trigger queue overflow. CountCandOverflow plus CountTriggerOverflow equals the events of
    the ErrCandOverflow and ErrTriggerOverflow entries plus LOG_OVERFLOW, no kind has more
    events logged than dropped, and a lost event raises the log-overflow interrupt."""
    seed = 39
    config = search_config(2, 64, 64, seed=seed, cand_threshold=6 * 64,
                           trigger_threshold=7 * 64, link_sweep=1, link_time=1, link_width=0,
                           trigger_holdoff=0)
    sigma_units = noise_power(config, ROUNDS, seed)
    for beam in range(config.beams):
        for pulse in pulse_train(config, beam):
            _, profile = inject(np.random.default_rng(seed), config.channels,
                                ROUNDS * GRAIN_SAMPLES, pulse, *BAND)
            sigma_units[beam] += profile
    run = Run(dut, config, ROUNDS, seed, as_power(sigma_units), ring_slots=RING_SLOTS,
              bench_options={"trigger_ready": 0.0})
    await run.bring_up()
    registers = run.bench.registers

    # Send every round with the trigger port held and the ring unread
    await run.send()
    await run.wait_idle()
    held = {name: await read_counter(registers, name)
            for name in ("CountCandOverflow", "CountTriggerOverflow")}
    dut._log.info("idle with trig_ready_i low and the ring unread: %s", held)
    problems = [f"{name} is 0, so its queue never overflowed" for name, value in held.items()
                if value == 0]

    # Release the trigger port, read the ring, then close and pop the log
    run.bench.triggers.ready_probability = 1.0
    await run.bench.clock.cycles(RELEASE_CYCLES)
    await run.settle()
    counts = {name: await read_counter(registers, name)
              for name in ("CountCandOverflow", "CountTriggerOverflow")}
    await close_log(run.bench)
    entries, overflow = await drain_log(run.bench)
    status = await registers.read("IRQ_STATUS")
    lost_irq = status >> registers.const("IrqLogOverflow") & 1
    logged = {kind: sum(entry.count for entry in entries if entry.kind == kind)
              for kind in OVERFLOW_KINDS}
    dut._log.info("%d trigger records, %d descriptors read; CountCandOverflow %d, "
                  "CountTriggerOverflow %d; events logged %s; LOG_OVERFLOW %d, interrupt %d",
                  len(run.bench.triggers.records), len(run.ring.descriptors),
                  counts["CountCandOverflow"], counts["CountTriggerOverflow"], logged, overflow,
                  lost_irq)

    # Check that every drop is logged once or counted as lost
    dropped = sum(counts.values())
    if dropped != sum(logged.values()) + overflow:
        problems.append(f"CountCandOverflow {counts['CountCandOverflow']} and "
                        f"CountTriggerOverflow {counts['CountTriggerOverflow']}, but "
                        f"{logged['ErrCandOverflow']} ErrCandOverflow and "
                        f"{logged['ErrTriggerOverflow']} ErrTriggerOverflow events logged and "
                        f"LOG_OVERFLOW {overflow}")
    for kind, name in zip(OVERFLOW_KINDS, counts):
        if logged[kind] > counts[name]:
            problems.append(f"{logged[kind]} {kind} events logged, {name} {counts[name]}")
    if overflow and not lost_irq:
        problems.append(f"LOG_OVERFLOW {overflow} without the log-overflow interrupt, "
                        f"IRQ_STATUS 0x{status:02x}")
    others = [str(entry) for entry in entries if entry.kind not in OVERFLOW_KINDS]
    if others:
        problems.append(f"unexpected log entries: {others}")
    finish(dut._log, problems)

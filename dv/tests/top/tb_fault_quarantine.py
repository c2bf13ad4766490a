"""Quarantine and rejoin of one beam"""

import cocotb

from nspmodel.dedisperse import Pulse
from nspmodel.faults import SpanReport, react, rejoin_grain
from nsptb.axi_memory import SLVERR
from nsptb.bringup import PAGE_BYTES, commit
from nsptb.invariants import Injected, close_log, compare_rows
from tb_datapath import run_config
from tb_fault_run import (BEAMS, CHANNELS, DELAY, FAULTED, HEALTHY, LARGEST_SWEEP, QUARANTINE,
                          REJOIN_BOUND, FaultRun, compare_outputs, finish_checks, items_of,
                          rejoin_delay)

STALL_GRAINS = 2
QUAR_GRAINS = 2
STALL_FIRST = 2
ARM_GRAIN = 6
PAUSE_GRAIN = 10
ERR_LIMIT = 2
DOUBLE_BIT = (0, 1)
FLIP_BEATS = 64
LINK_GRAINS = 2
CLOSE_GRAINS = 3
PLAN_GRAINS = 64
REGION_FRAME = 4
REGION_PAUSE = 7
REGION_QUAR_GRAINS = 64

# Refused reads return poisoned, and a poisoned prefix record restarts the row's prefix, which
# the boxcar logs as a consequence rather than as a fault of its own
POISON_FOLLOWERS = (("ErrPrefixRestart", "UnitBoxcar"),)


def run_grains(rejoin):
    """Grains that carry the rejoin pulse to its end and close its cluster."""
    return (rejoin * 8 + LARGEST_SWEEP + 32) // 8 + LINK_GRAINS + CLOSE_GRAINS


def fault_registers(error_limit=None):
    registers = {"STALL_GRAINS": STALL_GRAINS, "QUAR_GRAINS": QUAR_GRAINS}
    if error_limit is not None:
        registers["ERR_LIMIT"] = error_limit
    return registers


def stall_plan(seed):
    """Spans lost by the stall, the reactions the specification gives and the rejoin grain."""
    config = run_config(BEAMS, CHANNELS, DELAY, seed, search=True)
    lost = {(FAULTED, grain) for grain in range(STALL_FIRST, STALL_FIRST + STALL_GRAINS)}
    reports = [SpanReport(beam, sequence, (beam, sequence) in lost, (beam, sequence) not in lost)
               for sequence in range(PLAN_GRAINS) for beam in range(config.beams)]
    reactions = react(config, reports, STALL_GRAINS, QUAR_GRAINS)
    return lost, reactions, rejoin_grain(reactions.changes, FAULTED)


def stall_injected(run, faulted):
    """The gap entries of the stalled spans and one stall entry."""
    injected = [Injected("ErrGap", "UnitIngest", event.beam, event.grain, event.grain)
                for event in faulted.events if event.kind == "ErrGap"]
    injected.append(Injected("ErrStall", "UnitCtrl", FAULTED, STALL_FIRST,
                             STALL_FIRST + STALL_GRAINS - 1, 1))
    return injected


async def check_quarantined_run(run, changes, rejoin, injected, ignore=(), exact_faulted=True):
    """Compare both beams with the models, check the invariants and the rejoin trigger."""
    clean = run.model()
    faulted = run.model(changes)
    expected = items_of(faulted)
    items = await run.finish(expected)
    problems = []

    # Compare the healthy beam with the error-free run
    clean_items = items_of(clean)
    problems += compare_rows(clean_items, items, {HEALTHY}, run.log)
    problems += compare_outputs(run, clean, {HEALTHY})
    assert compare_rows(clean_items, expected, {HEALTHY}, run.log) == [], \
        "the model changes the healthy beam's items when the other beam is quarantined"

    # Compare the faulted beam with the model of its state changes
    problems += compare_rows(expected, items, {FAULTED}, run.log)
    if exact_faulted:
        problems += compare_outputs(run, faulted, {FAULTED})

    # Measure the rejoin trigger
    model_triggers = [record for record in faulted.triggers
                      if record.beam == FAULTED and record.sample_time >= rejoin * 8]
    assert model_triggers, "the model raises no trigger after the rejoin, so the check is empty"
    delay = rejoin_delay(run, rejoin)
    run.log.info("rejoin at grain %d: first trigger of beam %d %s input samples later, model %d, "
                 "bound %d", rejoin, FAULTED, delay, model_triggers[0].sample_time - rejoin * 8,
                 REJOIN_BOUND)
    if delay is None:
        problems.append(f"no trigger of beam {FAULTED} after its rejoin at grain {rejoin}")
    elif delay > REJOIN_BOUND:
        problems.append(f"beam {FAULTED} triggered {delay} input samples after its rejoin, "
                        f"bound {REJOIN_BOUND}")

    more, _ = await run.invariants(items, injected, ignore)
    finish_checks(run, problems + more)


@cocotb.test()
async def stall(dut):
    """Beam 1 sends nothing for STALL_GRAINS grains, is quarantined, serves QUAR_GRAINS and
    rejoins, then triggers on a pulse at the largest sweep."""
    lost, reactions, rejoin = stall_plan(41)
    grains = run_grains(rejoin)
    run = FaultRun(dut, seed=41, grains=grains)
    run.log.info("stall of beam %d over grains %d to %d, model changes %s", FAULTED, STALL_FIRST,
                 STALL_FIRST + STALL_GRAINS - 1, reactions.changes)
    run.add_pulse(FAULTED, run.rejoin_pulse(rejoin))
    await run.start(fault_registers())
    await run.send_until(grains, lose=lost)
    injected = stall_injected(run, run.model(reactions.changes))
    await check_quarantined_run(run, reactions.changes, rejoin, injected)


async def memory_fault_case(dut, seed, arm, kind, error_limit=None):
    """Run to PAUSE_GRAIN, arm a memory fault on beam 1's region once its items reach
    ARM_GRAIN and wait for the quarantine. The beam leaves at the first span that ingest looks
    up after the quarantine, which depends on pipeline timing, so the grain is read from the
    beam's flush item and checked against the window of the fault. The rejoin pulse is placed
    after the latest rejoin that window allows.

    The faulted beam's candidates and triggers are not compared with the model, which takes
    every memory read as good, because a poisoned or unwritten record changes the beam's noise
    estimate and the estimate survives the rejoin."""
    latest_rejoin = PAUSE_GRAIN + QUAR_GRAINS
    grains = run_grains(latest_rejoin)
    run = FaultRun(dut, seed=seed, grains=grains)
    run.add_pulse(FAULTED, run.rejoin_pulse(latest_rejoin))
    await run.start(fault_registers(error_limit))
    low, high = run.region(FAULTED)
    state = {"armed": None}

    def watch(item):
        header = item["header"]
        if state["armed"] is None and header["beam"] == FAULTED and header["grain"] >= ARM_GRAIN:
            state["armed"] = arm(run, low, high)
            run.log.info("fault armed on beam %d's region 0x%x to 0x%x at cycle %d, grain %d",
                         FAULTED, low, high, run.bench.clock.cycle, header["grain"])

    run.monitor.listeners.append(watch)
    await run.send_until(PAUSE_GRAIN)
    await run.wait_state(FAULTED, QUARANTINE, f"the {kind} fault")
    assert state["armed"] is not None, "the fault was never armed"
    disarm(run)
    await run.send_until(grains)

    # Take the quarantine grain from the flush item and rejoin QUAR_GRAINS later
    await run.bench.watchdog.wait_for(lambda: flush_grain(run) is not None,
                                      f"the flush item of beam {FAULTED}")
    leave = flush_grain(run)
    run.log.info("beam %d left the search at grain %d", FAULTED, leave)
    assert ARM_GRAIN < leave <= PAUSE_GRAIN, \
        f"beam {FAULTED} left at grain {leave}, outside grains {ARM_GRAIN + 1} to {PAUSE_GRAIN}"
    rejoin = leave + QUAR_GRAINS
    changes = {leave: {FAULTED: "quarantine"}, rejoin: {FAULTED: "rejoin"}}
    injected = [Injected(kind, "UnitMem", FAULTED, ARM_GRAIN - 2, leave - 1,
                         1 if kind == "ErrWriteResponse" else None)]
    await check_quarantined_run(run, changes, rejoin, injected, exact_faulted=False)


def flush_grain(run, beam=FAULTED):
    for item in run.monitor.items:
        header = item["header"]
        if header["beam"] == beam and header["flush"] and header["state"] == QUARANTINE:
            return header["grain"]
    return None


def disarm(run):
    for entry in run.bench.memory.range_flips:
        entry["left"] = 0
    for entry in run.bench.memory.error_ranges:
        entry["count"] = 0


def write_error(run, low, high):
    run.bench.memory.inject_response(low, high, SLVERR, reads=False, writes=True, count=1)
    return True


def double_bit_reads(run, low, high):
    return run.bench.memory.flip_range(low, high, DOUBLE_BIT, FLIP_BEATS)


@cocotb.test()
async def write_response(dut):
    """One SLVERR write response on beam 1's region quarantines it at once."""
    await memory_fault_case(dut, 42, write_error, "ErrWriteResponse")


@cocotb.test()
async def error_limit(dut):
    """Double-bit errors in beam 1's reads above ERR_LIMIT quarantine it."""
    await memory_fault_case(dut, 43, double_bit_reads, "ErrUncorrectable", ERR_LIMIT)


@cocotb.test()
async def straddling_pulse(dut):
    """A pulse of beam 1 that starts before a stall quarantine and ends after the rejoin gives
    no candidate, while the same pulse in an error-free run does."""
    lost, reactions, rejoin = stall_plan(44)
    end = rejoin * 8 + 12
    pulse = Pulse(48.0, 4, end, 20.0)
    grains = (end + 8) // 8 + LINK_GRAINS + CLOSE_GRAINS + 4
    run = FaultRun(dut, seed=44, grains=grains)
    run.add_pulse(FAULTED, pulse)
    await run.start(fault_registers())
    await run.send_until(grains, lose=lost)
    clean = run.model()
    faulted = run.model(reactions.changes)
    clean_hits = [record for record in clean.candidates if record.beam == FAULTED]
    assert clean_hits, "the pulse gives no candidate even without the quarantine"
    assert not [record for record in faulted.candidates if record.beam == FAULTED
                and not record.flushed], "the model finds the straddling pulse"
    run.log.info("model: %d candidates of beam %d without the stall, none with it",
                 len(clean_hits), FAULTED)
    items = await run.finish(items_of(faulted))
    problems = compare_rows(items_of(clean), items, {HEALTHY}, run.log)
    problems += compare_rows(items_of(faulted), items, {FAULTED}, run.log)
    problems += compare_outputs(run, clean, {HEALTHY})
    problems += compare_outputs(run, faulted, {FAULTED})
    more, _ = await run.invariants(items, stall_injected(run, faulted))
    finish_checks(run, problems + more)


@cocotb.test()
async def region_violation(dut):
    """A commit that shrinks BEAM_STRIDE below the beam layout puts every beam's traffic
    outside its region. The layout is the same for every beam, so no setting can push one
    beam alone out. The commit primes every beam at its frame boundary, every searching beam
    is then quarantined and logged with ErrRegion, and the row stream follows the model up to
    the quarantine."""
    run = FaultRun(dut, seed=45, grains=REGION_PAUSE + 2)
    registers = fault_registers()
    registers["QUAR_GRAINS"] = REGION_QUAR_GRAINS
    await run.start(registers, frame_grains=REGION_FRAME)
    await run.send_until(REGION_FRAME - 1)
    stride = PAGE_BYTES
    await run.bench.registers.write("BEAM_STRIDE_LOW", stride & 0xFFFF_FFFF)
    await run.bench.registers.write("BEAM_STRIDE_HIGH", stride >> 32)
    await commit(run.bench)
    run.log.info("BEAM_STRIDE 0x%x committed, the layout needs 0x%x", stride,
                 run.plan.region_beats * 64)
    await run.send_until(REGION_PAUSE)
    for beam in (HEALTHY, FAULTED):
        await run.wait_state(beam, QUARANTINE, "the region violations")

    # Each beam leaves at the first span ingest looks up after its quarantine, read from its
    # flush item. Items from the frame boundary on carry the commit's epoch.
    await run.send_until(REGION_PAUSE + 2)
    await run.bench.watchdog.wait_for(
        lambda: None not in (flush_grain(run, HEALTHY), flush_grain(run, FAULTED)),
        "the flush items of both beams")
    leave = {beam: flush_grain(run, beam) for beam in (HEALTHY, FAULTED)}
    run.log.info("beams left the search at grains %s", leave)
    changes = {}
    for beam, grain in leave.items():
        assert REGION_FRAME < grain <= REGION_PAUSE, \
            f"beam {beam} left at grain {grain}, at or before the commit or after the pause"
        changes.setdefault(REGION_FRAME, {})[beam] = "prime"
        changes.setdefault(grain, {})[beam] = "quarantine"
    expected = items_of(run.model(changes))
    for item in expected:
        if item["header"]["grain"] >= REGION_FRAME:
            item["header"]["epoch"] = (run.epoch + 1) % 4
    items = await run.finish(expected)
    problems = compare_rows(expected, items, {HEALTHY, FAULTED}, run.log)
    injected = [Injected("ErrRegion", "UnitMem", beam, REGION_FRAME, leave[beam] - 1)
                for beam in (HEALTHY, FAULTED)]

    # Close the entries by command, because no later grain retires them once the input stops
    await close_log(run.bench)
    more, _ = await run.invariants(items, injected, ignore=POISON_FOLLOWERS)
    finish_checks(run, problems + more)

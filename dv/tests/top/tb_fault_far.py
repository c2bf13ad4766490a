"""Double-bit error in a far-stage word"""

import cocotb

from nsptb.invariants import Injected, close_log, compare_rows
from tb_fault_run import FAULTED, HEALTHY, FaultRun, finish_checks, items_of

ARM_GRAIN = 2
DOUBLE_BIT = (0, 1)
BEAT_BYTES = 64
CHANNELS = 256
DELAY = 64
GRAINS = 10


def changed_grains(expected, items, beam):
    """(grain, level) of the beam's items that differ from the error-free model, and the items
    with a row count above the model's."""
    want = [item for item in expected if item["header"]["beam"] == beam]
    got = [item for item in items if item["header"]["beam"] == beam]
    changed, raised = [], []
    for model, design in zip(want, got):
        header = model["header"]
        if model["rows"] != design["rows"]:
            changed.append((header["grain"], header["level"]))
        if any(row_got["count"] > row_want["count"]
               for row_want, row_got in zip(model["rows"], design["rows"])):
            raised.append((header["grain"], header["level"]))
    return changed, raised, len(want) == len(got)


@cocotb.test()
async def far_word_double_bit(dut):
    """Flip two bits of one far-history beat of beam 1 on its way back from memory, at 256
    channels so that two far stages run and the first stage's rows are stored as history.
    Beam 0's rows are bit-exact against the error-free model, the error is logged in one entry
    of beam 1, every row grain of beam 1 that differs from the error-free model lies inside
    that entry's grains, and no count rises above the model's."""
    run = FaultRun(dut, seed=93, grains=GRAINS, channels=CHANNELS,
                   delay=DELAY, search=False)
    await run.start()
    low, _ = run.region(FAULTED)
    far_low = low + sum(run.plan.boxcar_beats) * BEAT_BYTES
    far_high = low + run.plan.region_beats * BEAT_BYTES
    state = {"entry": None}

    def watch(item):
        header = item["header"]
        if state["entry"] is None and header["beam"] == FAULTED and header["grain"] >= ARM_GRAIN:
            state["entry"] = run.bench.memory.flip_range(far_low, far_high, DOUBLE_BIT, 1,
                                                         written_only=True)
            run.log.info("double-bit fault armed on beam %d's far history at grain %d",
                         FAULTED, header["grain"])

    run.monitor.listeners.append(watch)
    await run.send_until(GRAINS)
    expected = items_of(run.model())
    items = await run.finish(expected)
    assert state["entry"] is not None and state["entry"]["left"] == 0, \
        "no written far-history beat of beam 1 was read after the fault was armed"
    run.log.info("flipped reads: %s", run.bench.memory.flipped)
    problems = compare_rows(expected, items, {HEALTHY}, run.log)

    # Close the entry, whose span may reach past the run's last grain
    await close_log(run.bench)
    injected = [Injected("ErrUncorrectable", "UnitMem", FAULTED, ARM_GRAIN - 1,
                         GRAINS, 1)]
    more, entries = await run.invariants(items, injected)
    problems += more
    logged = [entry for entry in entries
              if (entry.kind, entry.beam) == ("ErrUncorrectable", FAULTED)]
    changed, raised, complete = changed_grains(expected, items, FAULTED)
    run.log.info("beam %d: logged %s, changed items (grain, level) %s", FAULTED,
                 [str(entry) for entry in logged], changed)
    if not complete:
        problems.append(f"beam {FAULTED} has a different number of items than the model")
    if not changed:
        problems.append(f"no item of beam {FAULTED} changed, so the poisoned read had no effect")
    if len(logged) == 1:
        outside = [(grain, level) for grain, level in changed if not logged[0].covers(grain)]
        if outside:
            problems.append(f"items {outside} of beam {FAULTED} differ from the error-free run "
                            f"outside the logged grains {logged[0].first} to {logged[0].last}")
    if raised:
        problems.append(f"items {raised} of beam {FAULTED} have a count above the model's")
    finish_checks(run, problems)

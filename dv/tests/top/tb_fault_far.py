"""Poisoned far-stage words"""

import cocotb

from nsptb.axi_memory import SLVERR
from nsptb.invariants import Injected, close_log, compare_rows
from tb_fault_run import FAULTED, HEALTHY, FaultRun, finish_checks, items_of

ARM_GRAIN = 2
DOUBLE_BIT = (0, 1)
BEAT_BYTES = 64
CHANNELS = 256
DELAY = 64
GRAINS = 10
ROW_FIELDS = ("subband", "row", "count", "last")


def row_fields(row):
    """The fields of a row beat that the row stream carries, without the monitor's cycle."""
    return tuple(row[field] for field in ROW_FIELDS) + (tuple(row["sample"]),)


def changed_grains(expected, items, beam):
    """(grain, level) of the beam's items that differ from the error-free model, and the items
    with a row count above the model's. Items are paired by grain and level, and rows by
    their fields alone, so that neither the monitor's own fields nor a missing item shift the
    comparison."""
    want = {(item["header"]["grain"], item["header"]["level"]): item for item in expected
            if item["header"]["beam"] == beam}
    got = {(item["header"]["grain"], item["header"]["level"]): item for item in items
           if item["header"]["beam"] == beam}
    changed, raised = [], []
    for key in sorted(want.keys() & got.keys()):
        model, design = want[key]["rows"], got[key]["rows"]
        if [row_fields(row) for row in model] != [row_fields(row) for row in design]:
            changed.append(key)
        if any(row_got["count"] > row_want["count"] for row_want, row_got in zip(model, design)):
            raised.append(key)
    return changed, raised, want.keys() == got.keys()


async def far_fault(dut, kind, arm):
    """Run two beams of 256 channels at D = 64, so that two far stages run and the first
    stage's rows are stored as history, and arm one fault on a written far-history beat of
    beam 1 once beam 1's items reach ARM_GRAIN. Beam 0's rows are bit-exact against the
    error-free model, the error is logged in one entry of beam 1, every row grain of beam 1
    that differs from the error-free model lies inside that entry's grains, and no count
    rises above the model's."""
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
            state["entry"] = arm(run.bench.memory, far_low, far_high)
            run.log.info("%s fault armed on beam %d's far history at cycle %d, after the item "
                         "of grain %d level %d", kind, FAULTED, run.bench.clock.cycle,
                         header["grain"], header["level"])

    run.monitor.listeners.append(watch)
    await run.send_until(GRAINS)
    expected = items_of(run.model())
    items = await run.finish(expected)
    assert state["entry"] is not None and state["entry"]["left"] == 0, \
        "no written far-history beat of beam 1 was read after the fault was armed"
    run.log.info("faulted reads (cycle, address, id): flipped %s, failed %s",
                 run.bench.memory.flipped, run.bench.memory.failed)
    problems = compare_rows(expected, items, {HEALTHY}, run.log)

    # Close the entry, whose span may reach past the run's last grain
    await close_log(run.bench)
    injected = [Injected(kind, "UnitMem", FAULTED, ARM_GRAIN - 1, GRAINS, 1)]
    more, entries = await run.invariants(items, injected)
    problems += more
    logged = [entry for entry in entries if (entry.kind, entry.beam) == (kind, FAULTED)]
    changed, raised, complete = changed_grains(expected, items, FAULTED)
    run.log.info("beam %d: logged %s, changed items (grain, level) %s", FAULTED,
                 [str(entry) for entry in logged], changed)
    if not complete:
        problems.append(f"beam {FAULTED} has other items than the model")
    if not changed:
        problems.append(f"no item of beam {FAULTED} changed, so the poisoned read had no effect")
    if len(logged) != 1:
        problems.append(f"{len(logged)} {kind} entries of beam {FAULTED}, expected one")
    else:
        outside = [(grain, level) for grain, level in changed if not logged[0].covers(grain)]
        if outside:
            problems.append(f"items {outside} of beam {FAULTED} differ from the error-free run "
                            f"outside the logged grains {logged[0].first} to {logged[0].last}")
    if raised:
        problems.append(f"items {raised} of beam {FAULTED} have a count above the model's")
    finish_checks(run, problems)


@cocotb.test()
async def far_word_double_bit(dut):
    """Flip two bits of one far-history beat of beam 1 on its way back from memory."""
    await far_fault(dut, "ErrUncorrectable",
                    lambda memory, low, high: memory.flip_range(low, high, DOUBLE_BIT, 1,
                                                                written_only=True))


@cocotb.test()
async def far_read_response(dut):
    """Answer one far-history read beat of beam 1 with SLVERR, which the block treats as an
    uncorrectable word."""
    await far_fault(dut, "ErrReadResponse",
                    lambda memory, low, high: memory.fail_range(low, high, SLVERR, 1,
                                                                written_only=True))

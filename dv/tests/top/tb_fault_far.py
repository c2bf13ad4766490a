"""Double-bit error in a far-stage word"""

import cocotb

from nsptb.invariants import Injected, compare_rows
from tb_fault_run import FAULTED, HEALTHY, FaultRun, finish_checks, items_of

CHANNELS = 256
DELAY = 128
# The run goes on past the poisoned grain until nsp_cluster's retired grain closes its entry
GRAINS = 10
ARM_GRAIN = 2
DOUBLE_BIT = (0, 1)
BEAT_BYTES = 64


def poisoned_item_problems(expected, items, entry, log):
    """Items of the faulted beam before the logged grain span equal the model, and inside it
    at least one row has a lower count, because a poisoned window contributes count 0. An
    earlier far stage's rows are stored as history, so later items of a level that lost count
    in the span may lose count too. No row count ever exceeds the model's."""
    want = [item for item in expected if item["header"]["beam"] == FAULTED]
    got = [item for item in items if item["header"]["beam"] == FAULTED]
    if len(want) != len(got):
        return [f"{len(got)} items of beam {FAULTED}, model {len(want)}"]
    if entry is None:
        return [f"no ErrUncorrectable entry of beam {FAULTED}"]
    problems = []
    before = ([], [])
    lowered_levels = set()
    later = []
    for model, design in zip(want, got):
        header = model["header"]
        grain = header["grain"]
        if grain < entry.first:
            before[0].append(model)
            before[1].append(design)
            continue
        lowered = 0
        for row_want, row_got in zip(model["rows"], design["rows"]):
            if row_got["count"] > row_want["count"]:
                problems.append(f"grain {grain} level {header['level']} row {row_want['row']}: "
                                f"count {row_got['count']} above the model's "
                                f"{row_want['count']}")
            lowered += row_got["count"] < row_want["count"]
        if entry.covers(grain):
            if lowered:
                lowered_levels.add(header["level"])
        elif compare_rows([model], [design], {FAULTED}, log):
            later.append((grain, header["level"]))
    problems += compare_rows(before[0], before[1], {FAULTED}, log)
    log.info("beam %d: levels %s lost count inside the logged grains %d to %d, later items "
             "that differ %s", FAULTED, sorted(lowered_levels), entry.first, entry.last, later)
    if not lowered_levels:
        problems.append(f"no item of beam {FAULTED} inside the logged grains {entry.first} to "
                        f"{entry.last} lost count to the poisoned word")
    for grain, level in later:
        if level not in lowered_levels:
            problems.append(f"beam {FAULTED} grain {grain} level {level} differs from the model "
                            f"after the logged grains, at a level that lost no count in them")
    return problems


@cocotb.test()
async def far_word_double_bit(dut):
    """Flip two bits of one far-history beat of beam 1 on its way back from memory. The
    healthy beam's rows stay those of the model, the error is logged once with beam 1 and the
    grain of the item that read the word, that item loses count, and no earlier item
    changes."""
    run = FaultRun(dut, seed=91, grains=GRAINS, channels=CHANNELS, delay=DELAY, search=False)
    await run.start()
    low, high = run.region(FAULTED)
    far_low = low + sum(run.plan.boxcar_beats) * BEAT_BYTES
    far_high = low + run.plan.region_beats * BEAT_BYTES
    state = {"entry": None}

    def watch(item):
        header = item["header"]
        if state["entry"] is None and header["beam"] == FAULTED and header["grain"] >= ARM_GRAIN:
            state["entry"] = run.bench.memory.flip_range(far_low, far_high, DOUBLE_BIT, 1,
                                                         written_only=True)
            run.log.info("double-bit fault armed on beam %d's far history 0x%x to 0x%x at "
                         "grain %d", FAULTED, far_low, far_high, header["grain"])

    run.monitor.listeners.append(watch)
    await run.send_until(GRAINS)
    expected = items_of(run.model())
    items = await run.finish(expected)
    assert state["entry"] is not None and state["entry"]["left"] == 0, \
        "no written far-history beat of beam 1 was read after the fault was armed"
    run.log.info("flipped reads: %s", run.bench.memory.flipped)
    problems = compare_rows(expected, items, {HEALTHY}, run.log)
    injected = [Injected("ErrUncorrectable", "UnitMem", FAULTED, ARM_GRAIN - 1, GRAINS, 1)]
    more, entries = await run.invariants(items, injected)
    logged = [entry for entry in entries if entry.kind == "ErrUncorrectable"]
    problems += poisoned_item_problems(expected, items, logged[0] if logged else None, run.log)
    finish_checks(run, problems + more)

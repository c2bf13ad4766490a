"""Double-bit error in a far-stage word"""

import cocotb

from nsptb.invariants import Injected, compare_rows
from tb_fault_run import FAULTED, HEALTHY, FaultRun, finish_checks, items_of

CHANNELS = 256
DELAY = 128
GRAINS = 6
ARM_GRAIN = 2
DOUBLE_BIT = (0, 1)
BEAT_BYTES = 64


def poisoned_item_problems(expected, items, entry, log):
    """Items of the faulted beam equal the model outside the logged grain span. Inside it,
    no row count exceeds the model's, because a poisoned window contributes count 0, and at
    least one row is lower."""
    want = [item for item in expected if item["header"]["beam"] == FAULTED]
    got = [item for item in items if item["header"]["beam"] == FAULTED]
    problems = []
    lowered = 0
    if len(want) != len(got):
        return [f"{len(got)} items of beam {FAULTED}, model {len(want)}"]
    outside = ([], [])
    for model, design in zip(want, got):
        grain = model["header"]["grain"]
        if entry is not None and entry.covers(grain):
            for row_want, row_got in zip(model["rows"], design["rows"]):
                if row_got["count"] > row_want["count"]:
                    problems.append(f"grain {grain} row {row_want['row']}: count "
                                    f"{row_got['count']} above the model's {row_want['count']}")
                lowered += row_got["count"] < row_want["count"]
        else:
            outside[0].append(model)
            outside[1].append(design)
    problems += compare_rows(outside[0], outside[1], {FAULTED}, log)
    log.info("beam %d: %d rows with a lowered count inside the logged span", FAULTED, lowered)
    if not lowered:
        problems.append("no row of the faulted beam lost count to the poisoned word")
    return problems


@cocotb.test()
async def far_word_double_bit(dut):
    """Flip two bits of one far-history beat of beam 1 on its way back from memory. The
    healthy beam's rows stay those of the model, the error is logged once with beam 1 and its
    grain, and only the items that read the word lose count."""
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

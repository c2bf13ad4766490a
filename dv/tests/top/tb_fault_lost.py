"""Lost grains and the weight plane"""

import cocotb

from nsptb.invariants import Injected, check_count_bound, check_tracks, compare_rows
from tb_fault_run import FAULTED, HEALTHY, FaultRun, finish_checks, items_of

CHANNELS = 256
DELAY = 128
GRAINS = 13
LOST_GRAIN = 2
BOUND_ROWS = range(65)


@cocotb.test()
async def lost_grain_counts(dut):
    """Lose every packet of beam 1's grain 2. The row stream equals the model, every level-0
    row grain of both beams equals its track sum, and on rows 0 to 64 of beam 1 no count falls
    below the samples that one level sample reads. The gaps are logged once and the samples
    are counted as flagged."""
    run = FaultRun(dut, seed=61, grains=GRAINS, channels=CHANNELS, delay=DELAY, search=False)
    await run.start()
    await run.send_until(GRAINS, lose={(FAULTED, LOST_GRAIN)})
    results = run.model()
    expected = items_of(results)
    items = await run.finish(expected)
    problems = compare_rows(expected, items, {HEALTHY, FAULTED}, run.log)
    for beam in (HEALTHY, FAULTED):
        problems += check_tracks(run.plan, results.cleaned, items, beam, 0, run.log)
    problems += check_count_bound(run.plan, results.cleaned, items, FAULTED, 0, BOUND_ROWS,
                                  run.log)
    injected = [Injected("ErrGap", "UnitIngest", FAULTED, LOST_GRAIN, LOST_GRAIN,
                         run.config.groups)]
    more, _ = await run.invariants(items, injected)
    finish_checks(run, problems + more)

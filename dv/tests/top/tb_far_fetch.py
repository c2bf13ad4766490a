"""Far history fetch with groups that read no beats"""

import cocotb

from nspmodel.plan import compute_plan, replace_ratios
from tb_datapath import run_config
from tb_e2e import Run

BAND = (1500.0, 1200.0)
STAGE = 8
STAGE_RATIOS = (48662, 60512)
ROUNDS = 5


def stage_plan(channels, delay):
    """The plan of the f^-2 shares with the two merges of stage 8 set to other ratios."""
    shares = compute_plan(channels, delay, *BAND, fit=False)
    return replace_ratios(shares, {(STAGE, subband): ratio
                                   for subband, ratio in enumerate(STAGE_RATIOS)})


@cocotb.test()
async def beatless_groups(dut):
    """One beam of 512 channels at D = 128 with the f^-2 shares, except stage 8's two merges
    at ratios 48,662 and 60,512. A group of the first merge waits for its history fetch while
    groups of the second merge that read no beats pass, and every row of five rounds equals
    the model."""
    seed = 39
    config = run_config(1, 512, 128, seed)
    config.top_frequency, config.bottom_frequency = BAND
    run = Run(dut, config, ROUNDS, seed)
    run.plan = stage_plan(config.channels, config.delay)
    for stage in (7, 8, 9):
        dut._log.info("stage %d: ratios %s, largest rows %s, depths %s", stage,
                      list(run.plan.ratio[stage]), list(run.plan.max_row[stage]),
                      list(run.plan.depth_log2[stage]))
    await run.bring_up()
    run.model()
    await run.send()
    await run.check_rows()

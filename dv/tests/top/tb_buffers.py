"""Near history beyond its beams' shares"""

import cocotb

from nspmodel.budget import near_history_need
from nsptb.invariants import close_log, drain_log
from tb_datapath import run_config
from tb_e2e import Run

BEAMS = 2
CHANNELS = 64
DELAY = 512
GRAINS = 3
STATE_QUARANTINE = 3
STATE_POLL = 500
STATE_LIMIT = 200_000

# Tail words of each level in the reduced build, shared evenly by the configured beams
LEVEL_WORDS = (1 << 15, 3 << 13, 3 << 13)


async def beam_state(bench, beam):
    await bench.registers.write("BEAM_SELECT", beam)
    return await bench.registers.read("BEAM_STATE")


@cocotb.test()
async def near_history_over_capacity(dut):
    """Two beams of 64 channels at D = 512 pass every commit check of the reduced build, but
    each beam's tails need more words than its share of the near history at levels 0, 1 and
    2. The rows whose tails fall outside the share raise ErrRegion of the near engine, and
    each beam is quarantined. No other error is logged."""
    config = run_config(BEAMS, CHANNELS, DELAY, seed=91)
    run = Run(dut, config, GRAINS, seed=91)
    for level in range(3):
        words, _ = near_history_need(run.plan, level)
        share = LEVEL_WORDS[level] // BEAMS
        dut._log.info("level %d: %d tail words per beam, share %d", level, words, share)
        assert words > share, f"level {level} tails fit the share, so the case tests nothing"
    await run.bring_up()
    await run.send()

    # Wait for both beams to leave the search
    start = run.bench.clock.cycle
    states = {}
    while True:
        states = {beam: await beam_state(run.bench, beam) for beam in range(BEAMS)}
        if all(state == STATE_QUARANTINE for state in states.values()):
            break
        assert run.bench.clock.cycle - start < STATE_LIMIT, f"beam states {states}"
        await run.bench.clock.cycles(STATE_POLL)
    dut._log.info("both beams quarantined at cycle %d", run.bench.clock.cycle)
    await run.bench.clock.cycles(5000)

    # Check the log
    await close_log(run.bench)
    entries, overflow = await drain_log(run.bench)
    problems = []
    for beam in range(BEAMS):
        if not [entry for entry in entries if (entry.kind, entry.unit, entry.beam) ==
                ("ErrRegion", "UnitNear", beam)]:
            problems.append(f"no ErrRegion entry of the near engine for beam {beam}")
    others = [str(entry) for entry in entries if (entry.kind, entry.unit) !=
              ("ErrRegion", "UnitNear")]
    if others:
        problems.append(f"other log entries: {others}")
    if overflow:
        problems.append(f"LOG_OVERFLOW {overflow}")
    for problem in problems:
        dut._log.error("%s", problem)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"

"""Near history beyond its beams' shares"""

import cocotb

from nspmodel.budget import near_history_need
from nspmodel.config import register_values
from nsptb.bringup import (commit, frame_packet, load_plan, pending_of, set_regions,
                           wait_applied, write_enables)
from tb_datapath import run_config
from tb_e2e import Run

BEAMS = 2
CHANNELS = 64
DELAY = 512
GRAINS = 3
STATE_OFF = 0
BEAMS_LOG2_MASK = 0xF

# Tail words of each level in the reduced build, shared evenly by the configured beams
LEVEL_WORDS = (1 << 15, 3 << 13, 3 << 13)


async def beam_state(bench, beam):
    await bench.registers.write("BEAM_SELECT", beam)
    return await bench.registers.read("BEAM_STATE")


@cocotb.test()
async def near_history_over_capacity(dut):
    """Two beams of 64 channels at D = 512 need more tail words than each beam's share of the
    near history at levels 0, 1 and 2. The geometry applies with every beam off, but the commit
    that enables the beams is refused with PSLVERR and leaves nothing pending, so both beams stay
    OFF. With one beam configured the share doubles, and the same plan is taken."""
    config = run_config(BEAMS, CHANNELS, DELAY, seed=91)
    run = Run(dut, config, GRAINS, seed=91)
    for level in range(3):
        words, visits = near_history_need(run.plan, level)
        share = LEVEL_WORDS[level] // BEAMS
        dut._log.info("level %d: %d tail words and %d pointer words per beam, tail share %d",
                      level, words, visits, share)
        assert words > share, f"level {level} tails fit the share, so the case tests nothing"
        assert words <= LEVEL_WORDS[level], f"level {level} tails do not fit one beam's share"
    bench = run.bench
    bench.start()
    run.monitor.start()
    await bench.reset()
    await bench.wait_init()
    registers = bench.registers

    # Apply the geometry with every beam off, which no share check concerns
    await load_plan(bench, run.plan, config.plan_bank)
    values = register_values(config)
    for name, value in values.items():
        if not name.startswith("BEAM_ENABLE"):
            await registers.write(name, value)
    await write_enables(bench, ())
    await set_regions(bench, run.plan, config.beams)
    await commit(bench)
    assert await bench.axis.send([frame_packet()]), "reset cut the frame packet short"
    await wait_applied(bench)
    dut._log.info("geometry of %d beams applied with every beam off", BEAMS)

    # Enable both beams: the commit is refused
    problems = []
    await write_enables(bench, range(BEAMS))
    result = await registers.write("CONTROL", 1 << registers.const("ControlCommitBit"),
                                   expect_error=None)
    status = await registers.read("STATUS")
    dut._log.info("commit enabling %d beams: PSLVERR %d, STATUS 0x%08x", BEAMS, result.error,
                  status)
    if not result.error:
        problems.append("the commit that enables both beams was taken")
    if pending_of(bench, status):
        problems.append(f"a refused commit left STATUS 0x{status:08x} pending")
    states = {beam: await beam_state(bench, beam) for beam in range(BEAMS)}
    if any(state != STATE_OFF for state in states.values()):
        problems.append(f"beam states {states} after the refused commit")

    # Configure one beam, whose share holds the plan's tails
    await registers.write("MODE", values["MODE"] & ~BEAMS_LOG2_MASK)
    await write_enables(bench, [0])
    result = await registers.write("CONTROL", 1 << registers.const("ControlCommitBit"),
                                   expect_error=None)
    status = await registers.read("STATUS")
    dut._log.info("commit enabling one beam of one: PSLVERR %d, STATUS 0x%08x", result.error,
                  status)
    if result.error or not pending_of(bench, status):
        problems.append("the commit with one beam configured was refused")
    for problem in problems:
        dut._log.error("%s", problem)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"

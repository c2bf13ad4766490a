"""Commit that moves the data base under a running search"""

import cocotb

from nsptb.bringup import DATA_BASE, beam_stride, commit
from tb_datapath import run_config
from tb_e2e import Run

FRAME_GRAINS = 4
FIRST_ROUNDS = 10
LATER_ROUNDS = 12
MOVE_STRIDES = 2

# Frame boundary that applies the commit, the first after the idle gap
SWITCH = -(-FIRST_ROUNDS // FRAME_GRAINS) * FRAME_GRAINS


@cocotb.test()
async def data_base_moved(dut):
    """One beam of 128 channels, D = 64. After ten rounds the block goes idle, DATA_BASE_LOW
    moves two beam strides higher and a commit follows, then twelve more rounds run. The
    commit applies at the frame boundary of grain 12 and primes the beam there, so every row
    from that grain on equals the recursion with the history before it read as empty."""
    seed = 38
    config = run_config(1, 128, 64, seed)
    run = Run(dut, config, FIRST_ROUNDS + LATER_ROUNDS, seed, frame_grains=FRAME_GRAINS)
    await run.bring_up()
    next_epoch = (run.epoch + 1) % 4
    run.model(state_changes={SWITCH: {0: "prime"}}, epoch_changes={SWITCH: next_epoch})
    dut._log.info("model: epoch %d and a prime start from grain %d", next_epoch, SWITCH)

    # Search ten rounds and let the block go idle
    await run.send(0, FIRST_ROUNDS)
    await run.wait_idle()
    dut._log.info("idle after %d rounds at cycle %d, %d row items seen", FIRST_ROUNDS,
                  run.bench.clock.cycle, len(run.monitor.items))

    # Move the data base two beam strides higher and commit
    stride = beam_stride(run.plan)
    base = DATA_BASE + MOVE_STRIDES * stride
    run.bench.memory.add_client("beam 0 moved", base, base + stride)
    await run.bench.registers.write("DATA_BASE_LOW", base & 0xFFFF_FFFF)
    await commit(run.bench)
    dut._log.info("DATA_BASE_LOW 0x%08x committed at cycle %d", base & 0xFFFF_FFFF,
                  run.bench.clock.cycle)

    # Send twelve more rounds and compare every item
    await run.send(FIRST_ROUNDS)
    await run.bench.registers.write("BEAM_SELECT", 0)
    prime_start = await run.bench.registers.read("BEAM_PRIME_START")
    dut._log.info("BEAM_PRIME_START %d after the commit", prime_start)
    checker = run.checker
    await run.bench.watchdog.wait_for(checker.update, "every expected item or a mismatch")
    in_rows = [text for text in checker.mismatches if " row " in text]
    assert not checker.mismatches, \
        (f"{len(checker.mismatches)} mismatches, first: {checker.mismatches[0]}, first in a "
         f"row: {in_rows[0] if in_rows else 'none'}")
    await run.check_rows()

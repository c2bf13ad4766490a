"""Shadow registers and COMMIT"""

import cocotb

from nsptb.bench import Bench

SHADOW_WRITES = {"CAND_THRESHOLD": 0x0280, "TRIG_THRESHOLD": 0x0500, "MIN_COUNT": 6,
                 "LINK_WIDTH": 2, "TRIG_HOLDOFF": 40}


def epoch_of(bench, status):
    return status >> bench.registers.const("StatusEpochLsb") & 0x3


def pending_of(bench, status):
    return status >> bench.registers.const("StatusCommitPendingBit") & 1


async def started(dut, seed, idle_limit=20000):
    bench = Bench(dut, seed=seed, idle_limit=idle_limit)
    bench.start()
    await bench.reset()
    await bench.wait_init()
    return bench


@cocotb.test()
async def writes_wait_for_commit(dut):
    """Shadow writes alone change neither the epoch nor the pending flag, and COMMIT
    stays pending with no input because no frame boundary passes."""
    bench = await started(dut, seed=41)
    registers = bench.registers
    status = await registers.read("STATUS")
    epoch = epoch_of(bench, status)
    assert not pending_of(bench, status), "commit pending straight after reset"
    for name, value in SHADOW_WRITES.items():
        await registers.write(name, value)
    await bench.clock.cycles(200)
    status = await registers.read("STATUS")
    assert epoch_of(bench, status) == epoch and not pending_of(bench, status), \
        f"STATUS 0x{status:08x} changed without COMMIT"

    # Commit with the input idle
    await registers.write("CONTROL", 1 << registers.const("ControlCommitBit"))
    status = await registers.read("STATUS")
    assert pending_of(bench, status), "COMMIT did not set the pending flag"
    await bench.clock.cycles(2000)
    status = await registers.read("STATUS")
    assert pending_of(bench, status) and epoch_of(bench, status) == epoch, \
        f"commit applied without a frame boundary: STATUS 0x{status:08x}"
    for name, value in SHADOW_WRITES.items():
        await registers.write(name, value ^ 1, expect_error=True)
        assert await registers.read(name) == value, f"{name} changed while a commit was pending"
    await registers.write("MASK_DATA", 1, expect_error=True)
    commit_irq = registers.const("IrqCommitDone")
    assert not await registers.read("IRQ_RAW") >> commit_irq & 1, "commit-done raised early"
    dut._log.info("commit pending with epoch %d after 2,000 idle cycles", epoch)


@cocotb.test()
async def illegal_commit_is_refused(dut):
    """A commit with an illegal MODE or FRAME_GRAINS returns PSLVERR and leaves nothing pending."""
    bench = await started(dut, seed=43)
    registers = bench.registers
    commit = 1 << registers.const("ControlCommitBit")
    legal_mode = await registers.read("MODE")
    span_three = legal_mode & ~(3 << registers.const("ModeSpanLsb")) | 3 << registers.const("ModeSpanLsb")
    channels_low = legal_mode & ~(0xF << registers.const("ModeChannelsLsb")) \
        | 5 << registers.const("ModeChannelsLsb")
    for name, value in (("MODE", span_three), ("MODE", channels_low), ("FRAME_GRAINS", 0)):
        original = await registers.read(name)
        await registers.write(name, value)
        await registers.write("CONTROL", commit, expect_error=True)
        status = await registers.read("STATUS")
        assert not pending_of(bench, status), f"{name} 0x{value:x}: commit pending after refusal"
        await registers.write(name, original)
        dut._log.info("commit with %s 0x%x refused", name, value)

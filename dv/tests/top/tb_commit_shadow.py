"""Shadow registers and COMMIT"""

import cocotb

from nsptb.bench import Bench
from nsptb.monitors import RowStreamMonitor
from nsptb.packets import PacketStream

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


@cocotb.test(expect_fail=True)
async def commit_applies_at_frame_boundary(dut):
    """A commit made mid-run changes the epoch of every item from the next frame boundary.

    Expected to fail until ingest and the transform reach the far-to-boxcar stream, because
    frame boundaries are counted in grains that only the data path produces."""
    bench = await started(dut, seed=42, idle_limit=5000)
    registers = bench.registers
    assert hasattr(dut, "far_to_boxcar_valid"), "far_to_boxcar_valid is not in nsp_top yet"
    monitor = RowStreamMonitor(dut, bench.clock, bench.watchdog)
    monitor.start()
    frame = await registers.read("FRAME_GRAINS")
    start_epoch = epoch_of(bench, await registers.read("STATUS"))

    # Enable beam 0 in the reset mode and run one frame
    await registers.write("BEAM_ENABLE", 1)
    await registers.write("CONTROL", 1 << registers.const("ControlCommitBit"))
    stream = PacketStream(beams=1, channels=64, span=8, seed=7)
    assert await bench.axis.send(stream.ordered(frame + frame // 2), stream)

    # Commit a threshold change in mid-frame and run two more frames
    status = await registers.read("STATUS")
    assert not pending_of(bench, status), "the enabling commit is still pending after a frame"
    first_epoch = epoch_of(bench, status)
    assert first_epoch == (start_epoch + 1) % 4
    await registers.write("CAND_THRESHOLD", 0x0300)
    await registers.write("CONTROL", 1 << registers.const("ControlCommitBit"))
    assert await bench.axis.send(stream.ordered(2 * frame), stream)
    await bench.watchdog.wait_for(lambda: len(monitor.items) >= 3 * frame * 3, "row items")

    # Check the epoch switches once, on a frame boundary
    switches = {}
    for item in monitor.items:
        header = item["header"]
        key = header["level"]
        if header["epoch"] != first_epoch:
            switches.setdefault(key, header["grain"])
        else:
            assert key not in switches, f"old epoch after the switch at grain {header['grain']}"
    assert set(switches) == {0, 1, 2}, f"epoch switched only at levels {sorted(switches)}"
    for level, grain in switches.items():
        assert grain % frame == 0 and grain > frame, f"level {level} switched at grain {grain}"
    status = await registers.read("STATUS")
    assert not pending_of(bench, status) and epoch_of(bench, status) == (first_epoch + 1) % 4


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

"""COMMIT at a frame boundary with the data path running"""

import cocotb

from nsptb.monitors import RowStreamMonitor
from nsptb.packets import PacketStream
from tb_commit_shadow import epoch_of, pending_of, started


@cocotb.test()
async def commit_applies_at_frame_boundary(dut):
    """A commit made mid-run changes the epoch of every item from the next frame boundary."""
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

"""COMMIT at a frame boundary with the data path running"""

import cocotb

from nspmodel import Config
from nspmodel.plan import compute_plan
from nsptb.bench import Bench
from nsptb.bringup import bring_up, commit, epoch_of, pending_of
from nsptb.monitors import RowStreamMonitor
from nsptb.packets import PacketStream

# Keep frames short so that three and a half of them stay within about a minute at 64 channels
FRAME_GRAINS = 2
LEVELS = 3
RELEASE_CYCLES = 500


@cocotb.test()
async def commit_applies_at_frame_boundary(dut):
    """A commit made mid-run changes the epoch of every item from the next frame boundary."""
    bench = Bench(dut, seed=42)
    bench.start()
    await bench.reset()
    await bench.wait_init()
    registers = bench.registers
    assert hasattr(dut, "far_to_boxcar_valid"), "far_to_boxcar_valid is not in nsp_top yet"
    monitor = RowStreamMonitor(dut, bench.clock, bench.watchdog)
    monitor.start()

    # Enable beam 0 in the reset geometry with a plan for its band
    config = Config(beams=1, channels=64, delay=64, span=8, top_frequency=1450.0,
                    bottom_frequency=1150.0, cand_threshold=0xFFFF, trigger_threshold=0xFFFF,
                    noise_var_seed=256 << 16, noise_mean_seed=16)
    plan = compute_plan(config.channels, config.delay, config.top_frequency,
                        config.bottom_frequency)
    first_epoch = await bring_up(bench, config, plan, frame_grains=FRAME_GRAINS)
    frame = await registers.read("FRAME_GRAINS")
    assert frame == FRAME_GRAINS, f"FRAME_GRAINS reads {frame}, written {FRAME_GRAINS}"

    # Run one and a half frames
    stream = PacketStream(beams=1, channels=64, span=8, seed=7)
    assert await bench.axis.send(stream.ordered(frame + frame // 2), stream)
    status = await registers.read("STATUS")
    assert not pending_of(bench, status), "the enabling commit is still pending after a frame"
    assert epoch_of(bench, status) == first_epoch
    dut._log.info("beam 0 enabled in epoch %d, %d grains sent", first_epoch, frame + frame // 2)

    # Commit a threshold change in mid-frame and run two more frames. Wait for ingest to
    # release the last round first, so the commit cannot meet the frame boundary just sent.
    await bench.clock.cycles(RELEASE_CYCLES)
    await registers.write("CAND_THRESHOLD", 0xFFF0)
    await commit(bench)
    assert await bench.axis.send(stream.ordered(2 * frame), stream)
    total = (frame + frame // 2 + 2 * frame) * LEVELS
    dut._log.info("threshold committed in mid-frame, waiting for %d items", total)
    await bench.watchdog.wait_for(lambda: len(monitor.items) >= total, "row items")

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
    dut._log.info("epoch switched at grains %s", switches)

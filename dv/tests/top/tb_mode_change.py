"""Mode change while beams drain"""

import cocotb
import numpy as np

from nspmodel import Model
from nspmodel.config import register_values
from nspmodel.dedisperse import Pulse
from nspmodel.packets import build_packet
from nspmodel.plan import compute_plan
from nsptb.bringup import (commit, load_plan, pending_of, set_regions, wait_applied,
                           write_enables)
from nsptb.packets import Packet, PacketStream
from tb_datapath import (GRAIN_SAMPLES, ItemChecker, check_descriptors, check_triggers,
                         expected_items, pulse_power, run_config)
from tb_e2e import Run, search_config

FRAME_GRAINS = 4
SWITCH = 2 * FRAME_GRAINS
FIRST_GRAINS = 3 * FRAME_GRAINS
SECOND_GRAINS = 6
SECOND_PLAN_BANK = 1
FRAME_POWER = 1000
STATUS_POLL = 64
COMMIT_LIMIT = 20_000


async def wait_pending_clear(bench):
    """Poll STATUS until no commit is pending and return it. Ingest may release the round
    that raises the frame boundary some cycles after its last packet was taken."""
    start = bench.clock.cycle
    while True:
        status = await bench.registers.read("STATUS")
        if not pending_of(bench, status):
            bench.log.info("commit applied, seen at cycle %d", bench.clock.cycle)
            return status
        assert bench.clock.cycle - start < COMMIT_LIMIT, \
            f"commit still pending {COMMIT_LIMIT} cycles after the wait began"
        await bench.clock.cycles(STATUS_POLL)


@cocotb.test()
async def mode_change_while_draining(dut):
    """Both beams of a 2 x 64 run are disabled by a commit while each has an open cluster.
    As soon as that commit applies, and while the beams drain, a new geometry of one beam of
    128 channels is committed as *Geometry changes* describes. The first run ends with a
    flush item and a flushed candidate per beam, and the new geometry runs as the model says."""
    first = search_config(2, 64, 64, seed=59)
    pulses = [(1, Pulse(24.0, 4, SWITCH * GRAIN_SAMPLES - 3, 25.0)),
              (0, Pulse(30.0, 2, SWITCH * GRAIN_SAMPLES - 4, 20.0))]
    power = pulse_power(first, pulses, np.random.default_rng(59), FIRST_GRAINS * GRAIN_SAMPLES)
    run = Run(dut, first, FIRST_GRAINS, 59, power, frame_grains=FRAME_GRAINS)
    await run.bring_up()
    bench = run.bench
    results = run.model(state_changes={SWITCH: {0: "off", 1: "off"}},
                        epoch_changes={SWITCH: (run.epoch + 1) % 4})
    flushed = [candidate.beam for candidate in results.candidates if candidate.flushed]
    assert sorted(flushed) == [0, 1], f"the model flushes candidates of beams {flushed}"

    # Disable both beams at the frame boundary of the switch
    await run.send(0, SWITCH - 2)
    await run.wait_grain(1, SWITCH - 3)
    await write_enables(bench, [])
    await commit(bench)
    sender = cocotb.start_soon(bench.axis.send(run.packets[(SWITCH - 2) * first.beams
                                                           * first.groups:], run.stream))
    await wait_pending_clear(bench)
    dut._log.info("beams disabled at cycle %d, %d row items seen so far", bench.clock.cycle,
                  len(run.monitor.items))

    # Commit the new geometry with every beam disabled while the beams drain
    second = run_config(1, 128, 64, seed=60)
    second.plan_bank = SECOND_PLAN_BANK
    second_plan = compute_plan(second.channels, second.delay, second.top_frequency,
                               second.bottom_frequency)
    await load_plan(bench, second_plan, second.plan_bank)
    for name, value in register_values(second).items():
        if not name.startswith("BEAM_ENABLE"):
            await bench.registers.write(name, value)
    await set_regions(bench, second_plan, second.beams)
    await commit(bench)
    assert await sender, "reset cut the packet input short"

    # Make the frame boundary with one packet of the old geometry at the next frame
    frame = Packet(0, 0, FIRST_GRAINS // first.grains_per_span, first.span,
                   np.full((first.span, 32), FRAME_POWER, dtype=np.uint16))
    assert await bench.axis.send([frame]), "reset cut the frame packet short"
    status = await wait_pending_clear(bench)
    dut._log.info("new geometry applied, STATUS 0x%08x", status)

    # Check the first run's items, flush items, candidates and triggers, and keep a trigger
    # mismatch until the new geometry has been checked too
    await run.check_rows()
    await run.ring.drain()
    check_descriptors(dut._log, results.descriptors, run.ring.descriptors)
    problems = []
    try:
        check_triggers(dut._log, results.triggers, bench.triggers.records)
    except AssertionError as error:
        dut._log.error("first run's triggers: %s", error)
        problems.append(f"first run's triggers: {error}")

    # Enable the beam of the new geometry and run it from sequence 0
    await write_enables(bench, second.enabled)
    await commit(bench)
    epoch = (run.epoch + 3) % 4
    stream = PacketStream(beams=second.beams, channels=second.channels, span=second.span,
                          seed=60)
    packets = stream.ordered(SECOND_GRAINS // second.grains_per_span)
    model = Model(second, plan=second_plan, epoch=epoch)
    second_results = model.run([build_packet(packet.beam, packet.first_channel,
                                             packet.sequence, packet.power)
                                for packet in packets])
    checker = ItemChecker(expected_items(second_results.row_beats), run.monitor, dut._log)
    checker.position = len(run.monitor.beats)
    dut._log.info("new geometry: %d packets, model expects %d items in epoch %d",
                  len(packets), len(checker.expected), epoch)
    sender = cocotb.start_soon(bench.axis.send(packets, stream))
    await wait_applied(bench, sender)
    assert await sender, "reset cut the packet input short"
    run.checker = checker
    await run.check_rows()
    assert not problems, problems[0]

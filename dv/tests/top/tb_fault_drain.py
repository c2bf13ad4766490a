"""Mode change while a beam drains"""

import cocotb

from nspmodel import Model
from nspmodel.config import register_values
from nspmodel.dedisperse import Pulse
from nspmodel.plan import compute_plan
from nsptb.bringup import (commit, epoch_of, frame_packet, load_plan, set_regions, wait_applied,
                           write_enables)
from nsptb.invariants import compare_rows
from tb_datapath import BAND, run_config
from tb_fault_run import (BEAMS, CHANNELS, DELAY, FAULTED, FaultRun, compare_outputs,
                          finish_checks, items_of)

NEW_DELAY = 2 * DELAY
NEW_BANK = 1
FRAME_GRAINS = 4
QUARANTINE_GRAIN = 6
SWITCH_GRAIN = 8
GRAINS = 12
COMMAND_QUARANTINE = 1
OPEN_PULSE = Pulse(20.0, 2, 8 * QUARANTINE_GRAIN - 4, 20.0)


async def bring_up_both(run, new_plan):
    """Bring-up with both plans loaded and beam regions large enough for the larger one."""
    bench = run.bench
    registers = bench.registers
    await load_plan(bench, run.plan, run.config.plan_bank)
    await load_plan(bench, new_plan, NEW_BANK)
    for name, value in register_values(run.config).items():
        if not name.startswith("BEAM_ENABLE"):
            await registers.write(name, value)
    await registers.write("FRAME_GRAINS", FRAME_GRAINS)
    await write_enables(bench, ())
    await set_regions(bench, new_plan, BEAMS)
    await commit(bench)
    assert await bench.axis.send([frame_packet()]), "reset cut the frame packet short"
    status = await wait_applied(bench)
    await write_enables(bench, run.config.enabled)
    await commit(bench)
    return (epoch_of(bench, status) + 1) % 4


def caught_up(run, grain):
    return any(item["header"]["beam"] == FAULTED and item["header"]["grain"] >= grain
               for item in run.monitor.items)


@cocotb.test()
async def mode_change_while_draining(dut):
    """Beam 1 is quarantined by the host with a cluster open, and a commit that doubles D and
    switches the plan bank applies two grains later, while the beam's flush item is still in
    flight. Items before the switch follow the old configuration, the flushed candidate
    appears once, and both beams prime under the new one."""
    run = FaultRun(dut, seed=81, grains=GRAINS)
    run.add_pulse(FAULTED, OPEN_PULSE)
    new_config = run_config(BEAMS, CHANNELS, NEW_DELAY, seed=81, search=True)
    new_config.plan_bank = NEW_BANK
    new_plan = compute_plan(CHANNELS, NEW_DELAY, *BAND)
    await run.start(bring=lambda run: bring_up_both(run, new_plan))
    registers = run.bench.registers

    # Quarantine beam 1 at the next span and commit the new mode behind it. Ingest looks the
    # state up when it releases a span, which can lag the input by grains, so the command
    # waits until beam 1's last sent grain has left the transform.
    await run.send_until(QUARANTINE_GRAIN)
    await run.bench.watchdog.wait_for(lambda: caught_up(run, QUARANTINE_GRAIN - 1),
                                      f"beam {FAULTED}'s grain {QUARANTINE_GRAIN - 1}")
    await registers.write("BEAM_SELECT", FAULTED)
    await registers.write("BEAM_COMMAND", COMMAND_QUARANTINE)
    await registers.write("MODE", register_values(new_config)["MODE"])
    await commit(run.bench)
    run.log.info("quarantine of beam %d and D = %d committed at cycle %d", FAULTED, NEW_DELAY,
                 run.bench.clock.cycle)
    await run.send_until(GRAINS)

    # Items before the switch follow the old mode, those after it the new one
    packets = [[word for word, _ in packet.beats()] for packet in run.good_packets()]
    old = Model(run.config, plan=run.plan, epoch=run.epoch,
                state_changes={QUARANTINE_GRAIN: {FAULTED: "quarantine"}}).run(packets)
    new = Model(new_config, plan=new_plan, epoch=(run.epoch + 1) % 4,
                prime_start=SWITCH_GRAIN).run(packets)
    expected = [item for item in items_of(old) if item["header"]["grain"] < SWITCH_GRAIN]
    expected += [item for item in items_of(new) if item["header"]["grain"] >= SWITCH_GRAIN]
    flushed = [candidate for candidate in old.candidates
               if candidate.beam == FAULTED and candidate.flushed]
    assert len(flushed) == 1, f"the model closes {len(flushed)} flushed clusters of beam 1"
    items = await run.finish(expected)
    problems = compare_rows(expected, items, set(range(BEAMS)), run.log)

    # Candidates and triggers of both configurations
    old.descriptors += new.descriptors
    old.triggers += new.triggers
    problems += compare_outputs(run, old, set(range(BEAMS)))
    more, _ = await run.invariants(items, [])
    finish_checks(run, problems + more)

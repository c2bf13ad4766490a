"""Ingest counters across the bring-up"""

import cocotb

from nspmodel.plan import compute_plan
from nsptb.bench import Bench
from nsptb.bringup import RESET_SPAN, bring_up, expected_received, needs_frame_packet, \
    wait_applied
from nsptb.counters import read_counters
from nsptb.packets import GROUP_CHANNELS, PacketStream
from tb_datapath import run_config

SEED = 23
GRAINS = 4
SETTLE_CYCLES = 2000
COUNTERS = ("CountReceived", "CountFlaggedGap", "CountFlaggedReject", "CountFlaggedShort",
            "CountFlaggedOff", "CountFlaggedQuar", "CountDuplicate", "CountLate",
            "CountCrcFail", "CountHeaderFail", "CountDroppedOff")


def after_bring_up(config, beam):
    """Nonzero counters of a beam once bring_up has returned. The frame packet of beam 0 is
    stored while every beam is OFF, so it is received, flagged OFF and dropped OFF."""
    if beam != 0 or not needs_frame_packet(config):
        return {}
    return {"CountReceived": 1, "CountFlaggedOff": GROUP_CHANNELS * RESET_SPAN,
            "CountDroppedOff": 1}


async def counts_case(dut, beams, channels, delay):
    """Bring the block up, send whole rounds with no fault, and compare every ingest counter
    of every beam with the specification's accounting before and after the run."""
    config = run_config(beams, channels, delay, SEED)
    plan = compute_plan(channels, delay, config.top_frequency, config.bottom_frequency)
    bench = Bench(dut, seed=SEED)
    bench.start()
    await bench.reset()
    await bench.wait_init()
    problems = []

    # Compare the counters after the bring-up
    await bring_up(bench, config, plan)
    dut._log.info("bring-up done at cycle %d, frame packet %s", bench.clock.cycle,
                  "sent" if needs_frame_packet(config) else "not needed")
    counters = await read_counters(bench.registers, COUNTERS, range(beams))
    for beam, values in counters.items():
        nonzero = {name: value for name, value in values.items() if value}
        dut._log.info("beam %d after the bring-up: %s", beam, nonzero)
        if nonzero != after_bring_up(config, beam):
            problems.append(f"beam {beam} counters {nonzero} after the bring-up, expected "
                            f"{after_bring_up(config, beam)}")

    # Send whole rounds in global order
    stream = PacketStream(beams=beams, channels=channels, span=config.span, seed=SEED)
    packets = stream.ordered(GRAINS)
    dut._log.info("sending %d packets of %d rounds", len(packets), GRAINS)
    assert await bench.axis.send(packets, stream), "reset cut the input short"
    await wait_applied(bench)
    await bench.clock.cycles(SETTLE_CYCLES)

    # Compare the counters after the run
    counters = await read_counters(bench.registers, COUNTERS, range(beams))
    for beam, values in counters.items():
        nonzero = {name: value for name, value in values.items() if value}
        dut._log.info("beam %d after %d rounds: %s", beam, GRAINS, nonzero)
        received = expected_received(config, GRAINS, beam)
        if values["CountReceived"] != received:
            problems.append(f"beam {beam} CountReceived {values['CountReceived']}, expected "
                            f"{received}")
        for name in COUNTERS[1:]:
            want = after_bring_up(config, beam).get(name, 0)
            if values[name] != want:
                problems.append(f"beam {beam} {name} {values[name]} after the run, expected "
                                f"{want}")
    for problem in problems:
        dut._log.error("%s", problem)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


@cocotb.test()
async def counts_after_geometry_change(dut):
    """Two beams of 64 channels. The bring-up applies the geometry with a frame packet of beam 0
    in the reset geometry, which beam 0's CountReceived counts beside the run's packets."""
    await counts_case(dut, 2, 64, 64)


@cocotb.test()
async def counts_in_reset_geometry(dut):
    """One beam of 64 channels, the reset geometry, which the bring-up applies with no packet."""
    await counts_case(dut, 1, 64, 64)

"""Reset with a beam in quarantine"""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from nsptb.bringup import frame_packet
from nsptb.clocking import value_of
from nsptb.invariants import read_counters
from tb_fault_run import FAULTED, QUARANTINE, FaultRun

COMMAND_QUARANTINE = 1
RESET_CYCLES = 6
QUARANTINE_GRAIN = 3
GRAINS = 10
INIT_DONE = 5
OFF = 0

# SCRUB_WORDS counts from the end of initialization, so it depends on when it is read
CLOCKED = ("SCRUB_WORDS",)


async def send_from_first_cycle(dut, clock, packet):
    """Drive the packet's beats from the cycle reset ends, each held until it is taken.
    Returns the cycle of the first beat's handshake."""
    first = None
    beats = packet.beats()
    index = 0
    dut.s_axis_tvalid_i.value = 1
    while index < len(beats):
        data, last = beats[index]
        dut.s_axis_tdata_i.value = data
        dut.s_axis_tlast_i.value = int(last)
        await ReadOnly()
        if value_of(dut.s_axis_tready_o):
            first = clock.cycle if first is None else first
            index += 1
        await FallingEdge(clock.clk)
    dut.s_axis_tvalid_i.value = 0
    dut.s_axis_tlast_i.value = 0
    return first


async def send_quietly(run, grains):
    """Send up to grains and return False when reset cuts the input short."""
    try:
        await run.send_until(grains)
    except AssertionError:
        return False
    return True


@cocotb.test()
async def reset_with_quarantine(dut):
    """Reset alone in mid-traffic while beam 1 is quarantined. An APB read and a packet start
    in the first cycle after reset ends, the read is served and the packet is taken once
    initialization is done, and the block is back in its reset state with the beam OFF."""
    run = FaultRun(dut, seed=71, grains=GRAINS)
    references = {}

    async def after_init(bench):
        references.update(await bench.snapshot())

    await run.start(after_init=after_init)
    bench = run.bench
    await run.send_until(QUARANTINE_GRAIN)
    await bench.registers.write("BEAM_SELECT", FAULTED)
    await bench.registers.write("BEAM_COMMAND", COMMAND_QUARANTINE)
    sender = cocotb.start_soon(send_quietly(run, GRAINS))
    await run.wait_state(FAULTED, QUARANTINE, "the host quarantine command")

    # Reset between packets of the running input
    await bench.clock.cycles(50)
    await bench.clock.assert_reset()
    await bench.clock.cycles(RESET_CYCLES)
    finished = await sender
    dut._log.info("input %s, %d beats taken", "finished before the reset" if finished else
                  "cut short by the reset", len(bench.axis.accepted))
    await bench.clock.release_reset()
    released = bench.clock.cycle

    # Start a read of ID and a packet in the first cycle after reset
    packet = frame_packet()
    packet_task = cocotb.start_soon(send_from_first_cycle(dut, bench.clock, packet))
    result = await bench.apb.transfer(bench.registers.address("ID"), write=False, now=True)
    dut._log.info("ID read from cycle %d took %d wait cycles", released, result.wait_cycles)
    problems = []
    if result.data != bench.registers.const("IdValue") or result.error:
        problems.append(f"ID read in the first cycle returned 0x{result.data:08x}, "
                        f"PSLVERR {int(result.error)}")
    await bench.wait_init()
    taken = await packet_task
    dut._log.info("packet presented from cycle %d, first beat taken at cycle %d", released,
                  taken)

    # Compare with the state after the first reset
    snapshot = await bench.snapshot()
    for name, value in references.items():
        if snapshot[name] != value and name not in CLOCKED:
            problems.append(f"{name} 0x{snapshot[name]:08x} after the reset, 0x{value:08x} "
                            f"after the first one")
    await bench.registers.write("BEAM_SELECT", FAULTED)
    state = await bench.registers.read("BEAM_STATE")
    if state != OFF:
        problems.append(f"beam {FAULTED} state {state} after reset, expected OFF")
    counters = await read_counters(bench, 2)
    expected = {0: {"CountReceived": 1, "CountFlaggedOff": packet.count * 32}, 1: {}}
    for beam, values in counters.items():
        nonzero = {name: value for name, value in values.items() if value}
        if nonzero != expected[beam]:
            problems.append(f"beam {beam} counters {nonzero} after the first-cycle packet, "
                            f"expected {expected[beam]}")
    level = await bench.registers.read("LOG_LEVEL")
    if level:
        problems.append(f"LOG_LEVEL {level} after reset")
    for problem in problems:
        dut._log.error("%s", problem)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"

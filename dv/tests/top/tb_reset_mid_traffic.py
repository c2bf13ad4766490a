"""Reset in mid-traffic"""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from nsptb.apb import ApbAborted
from nsptb.bench import Bench
from nsptb.packets import PacketStream

CHANGES = {"RING_SIZE": 128, "STALL_GRAINS": 3, "IRQ_ENABLE": 0x7F, "RFI_CLIP": 0x55,
           "BEAM_SELECT": 1, "FLUSH_TIMEOUT": 77}


async def fresh(dut, seed):
    bench = Bench(dut, seed=seed, apb_idle=(0, 2))
    bench.start()
    await bench.reset()
    await bench.wait_init()
    reference = await bench.snapshot()
    return bench, reference


async def compare_after_reset(bench, reference, what):
    """Check the block returns to its state after a fresh reset."""
    bench.memory.first_request_cycle = None
    state = {"done": False}
    quiet = cocotb.start_soon(bench.watch_quiet(lambda: state["done"], what))
    status = await bench.registers.read("STATUS")
    assert not status >> bench.init_done_bit() & 1, f"init-done still set right after {what}"
    await bench.wait_init()
    state["done"] = True
    await quiet
    snapshot = await bench.snapshot()
    differences = [f"{name} 0x{snapshot[name]:08x} vs 0x{reference[name]:08x}"
                   for name in reference if snapshot[name] != reference[name]]
    assert not differences, f"after {what}: " + "; ".join(differences)
    assert bench.memory.first_request_cycle is None, f"AXI request after {what}"


async def reset_in_transfer(bench, name, value, phase_cycles):
    """Start a write whose setup phase is driven at the next falling edge, and assert reset
    `phase_cycles` falling edges after that one."""
    address = bench.registers.address(name)
    task = cocotb.start_soon(bench.apb.transfer(address, write=True, data=value, idle_cycles=0))
    for _ in range(phase_cycles + 1):
        await FallingEdge(bench.clock.clk)
    await bench.clock.assert_reset(now=True)
    try:
        await task
        bench.log.info("write of %s completed before reset", name)
    except ApbAborted:
        bench.log.info("write of %s cut short by reset", name)
    await bench.clock.cycles(6)
    await bench.clock.release_reset()


@cocotb.test()
async def reset_during_apb_write(dut):
    """Reset after the setup phase and during the access phase of a write restores the
    fresh state."""
    bench, reference = await fresh(dut, seed=31)
    for phase in (1, 2):
        for name, value in CHANGES.items():
            await bench.registers.write(name, value)
        await reset_in_transfer(bench, "RING_READ_INDEX", 5, phase)
        await compare_after_reset(bench, reference, f"reset in APB phase {phase}")
        dut._log.info("reset in APB phase %d left the fresh state", phase)


@cocotb.test()
async def reset_during_packet(dut):
    """Reset while a packet is presented, then the block behaves as after a fresh reset."""
    bench, reference = await fresh(dut, seed=32)
    for name, value in CHANGES.items():
        await bench.registers.write(name, value)
    stream = PacketStream(beams=1, channels=64, span=8, seed=3)
    sender = cocotb.start_soon(bench.axis.send(stream.ordered(2), stream))
    await bench.clock.cycles(40)
    await bench.clock.assert_reset()
    await ReadOnly()
    assert int(dut.s_axis_tready_o.value) == 0, "s_axis_tready_o high during reset"
    await bench.clock.cycles(6)
    await bench.clock.release_reset()
    completed = await sender
    dut._log.info("packet sender %s, %d beats taken before reset", "finished" if completed else
                  "cut short", len(bench.axis.accepted))
    await compare_after_reset(bench, reference, "reset during a packet")


@cocotb.test()
async def back_to_back_resets(dut):
    """Reset during initialization, then again, and the block still initializes normally."""
    bench, reference = await fresh(dut, seed=33)
    for length in (1, 3):
        await bench.clock.reset(length)
        await bench.clock.cycles(length * 7)
    await compare_after_reset(bench, reference, "resets during initialization")

"""Initialization after reset"""

import random

import cocotb
from cocotb.triggers import FallingEdge

from nsptb.bench import READY_AFTER_RESET, Bench
from nsptb.clocking import value_of

WINDOWS = ("PLAN_DATA", "MASK_DATA", "COUNTER_DATA")


def init_done(bench, status):
    return bool(status >> bench.init_done_bit() & 1)


@cocotb.test()
async def windows_error_until_init_ends(dut):
    """Input stays not ready, no AXI request appears and table windows return PSLVERR
    until STATUS reports the end of initialization."""
    bench = Bench(dut, seed=11)
    bench.start()
    await bench.clock.assert_reset()
    state = {"done": False}
    quiet = cocotb.start_soon(bench.watch_quiet(lambda: state["done"]))
    await bench.clock.cycles(8)
    await bench.clock.release_reset()
    registers = bench.registers

    # Access every window while STATUS shows initialization running
    checked = {name: 0 for name in WINDOWS}
    done_seen = None
    while done_seen is None:
        for name in WINDOWS:
            before = await registers.read("STATUS")
            if init_done(bench, before):
                done_seen = bench.clock.cycle
                break
            write = name != "COUNTER_DATA" and random.Random(checked[name]).random() < 0.5
            result = await bench.apb.transfer(registers.address(name), write=write, data=0x1234,
                                              expect_error=None)
            after = await registers.read("STATUS")
            if not init_done(bench, after):
                assert result.error, f"{name} {'write' if write else 'read'} during " \
                    f"initialization ended without PSLVERR at cycle {result.cycle}"
                checked[name] += 1
            if bench.clock.cycle > 200_000:
                raise AssertionError("initialization did not end within 200,000 cycles")
    state["done"] = True
    quiet_cycles = await quiet
    dut._log.info("initialization seen done at cycle %d after %d quiet cycles; window accesses "
                  "checked %s", done_seen, quiet_cycles, checked)
    assert all(count > 0 for count in checked.values()), \
        f"initialization ended before every window could be tried: {checked}"
    assert bench.memory.first_request_cycle is None, "AXI request during initialization"

    # Use plain registers and every window
    await registers.write("RING_SIZE", 64)
    assert await registers.read("RING_SIZE") == 64
    await check_windows(bench)


async def check_windows(bench):
    """Write and read back a plan entry and a mask word, and read a counter."""
    registers = bench.registers
    generator = random.Random(5)
    plan_index_lsb = registers.const("PlanIndexLsb")
    entry = [generator.getrandbits(32) for _ in range(registers.const("PlanWords"))]
    entry[-1] &= 0x3FFF_FFFF
    apb = bench.apb

    # Write an entry as four consecutive words, then read it back the same way
    await registers.write("PLAN_ADDRESS", 3 << plan_index_lsb)
    for value in entry:
        result = await apb.write(registers.address("PLAN_DATA"), value)
        assert result.wait_cycles == 5, f"PLAN_DATA write took {result.wait_cycles} wait states"
    await registers.write("PLAN_ADDRESS", 3 << plan_index_lsb)
    for word, value in enumerate(entry):
        result = await apb.transfer(registers.address("PLAN_DATA"), write=False)
        assert result.data == value, f"plan entry 3 word {word}: 0x{result.data:08x}, wrote 0x{value:08x}"
        assert result.wait_cycles == 8, f"PLAN_DATA read took {result.wait_cycles} wait states"

    # Write two mask words and read them back
    await registers.write("MASK_ADDRESS", 1)
    await registers.write("MASK_DATA", 0x8000_0001)
    await registers.write("MASK_DATA", 0x0000_0100)
    await registers.write("MASK_ADDRESS", 1)
    assert await registers.read("MASK_DATA") == 0x8000_0001
    assert await registers.read("MASK_DATA") == 0x0000_0100
    await apb.write(registers.address("MASK_DATA"), 0xFFFF, strobe=0x3, expect_error=True)

    # Read a counter
    counter = registers.package.enums["counter_e"]["CountReceived"]
    await registers.write("COUNTER_SELECT", counter << registers.const("CounterIndexLsb"))
    result = await apb.transfer(registers.address("COUNTER_DATA"), write=False)
    assert result.data == 0, "received count is not zero after reset"
    assert result.wait_cycles == 5, f"COUNTER_DATA read took {result.wait_cycles} wait states"


@cocotb.test()
async def init_done_interrupt(dut):
    """The init-done interrupt raises irq_o when enabled and clears on a write of one."""
    bench = Bench(dut, seed=12)
    bench.start()
    await bench.reset()
    registers = bench.registers
    bit = registers.const("IrqInitDone")
    await registers.write("IRQ_ENABLE", 1 << bit)

    # Wait for irq_o
    start = bench.clock.cycle
    while value_of(dut.irq_o) != 1:
        await FallingEdge(dut.clk_i)
        assert bench.clock.cycle - start < 200_000, "no init-done interrupt within 200,000 cycles"
    dut._log.info("irq_o rose at cycle %d", bench.clock.cycle)
    status = await registers.read("STATUS")
    assert status >> bench.init_done_bit() & 1, "irq_o rose before STATUS showed init done"
    irq_status = await registers.read("IRQ_STATUS")
    assert irq_status == 1 << bit, f"IRQ_STATUS 0x{irq_status:x}, only init-done can be raised"
    await check_windows(bench)

    # Clear by writing one
    await registers.write("IRQ_STATUS", 1 << bit)
    await bench.clock.cycles(4)
    assert not await registers.read("IRQ_STATUS") >> bit & 1, "IRQ_STATUS bit did not clear"
    assert value_of(dut.irq_o) == 0, "irq_o still high after the clear"
    assert bench.memory.first_request_cycle is None


@cocotb.test()
async def memory_port_ready_during_init(dut):
    """rready and bready are low in reset and high from the end of reset on, with no request."""
    bench = Bench(dut, seed=13, memory_options={"ready_after_reset": READY_AFTER_RESET})
    bench.start()
    await bench.reset()
    await bench.wait_init()
    await bench.clock.cycles(100)
    assert bench.memory.violations == []
    assert bench.memory.first_request_cycle is None

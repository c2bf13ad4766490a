"""Accesses in the first cycle after reset and after initialization"""

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from nsptb.bench import POLL_SLACK, Bench
from nsptb.clocking import value_of
from nsptb.packets import PacketStream


@cocotb.test()
async def apb_in_first_cycle_after_reset(dut):
    """A read of ID whose setup phase starts in the first cycle after rst_ni rises
    completes without PSLVERR and returns the ID."""
    bench = Bench(dut, seed=21)
    bench.start()
    await bench.clock.assert_reset()
    await bench.clock.cycles(8)
    await bench.clock.release_reset()
    result = await bench.apb.transfer(bench.registers.address("ID"), write=False, now=True)
    dut._log.info("ID read started at reset release, took %d wait cycles", result.wait_cycles)
    assert result.data == bench.registers.const("IdValue"), f"ID 0x{result.data:08x}"

    # Write in the first cycle after a second reset and read it back
    await bench.clock.assert_reset()
    await bench.clock.cycles(4)
    await bench.clock.release_reset()
    await bench.apb.transfer(bench.registers.address("RING_SIZE"), write=True, data=32, now=True)
    assert await bench.registers.read("RING_SIZE") == 32, "write in the first cycle was lost"


@cocotb.test()
async def apb_during_reset_waits(dut):
    """A read started while rst_ni is low waits with PREADY low and is served after release."""
    bench = Bench(dut, seed=24)
    bench.start()
    await bench.reset()
    await bench.clock.assert_reset()
    task = cocotb.start_soon(bench.apb.transfer(bench.registers.address("ID"), write=False,
                                                idle_cycles=0, through_reset=True))
    await bench.clock.cycles(12)
    assert not task.done(), "the read completed while rst_ni was low"
    await bench.clock.release_reset()
    result = await task
    dut._log.info("read started in reset completed %d cycles after release", bench.clock.cycle -
                  result.cycle + result.wait_cycles)
    assert result.data == bench.registers.const("IdValue") and not result.error


@cocotb.test()
async def window_access_in_first_cycle_after_init(dut):
    """Back-to-back window reads fail until initialization ends and succeed from then on,
    in agreement with STATUS read just before and just after each one."""
    bench = Bench(dut, seed=22)
    bench.start()
    await bench.reset()
    registers = bench.registers
    bit = bench.init_done_bit()
    address = registers.address("PLAN_DATA")
    successes = 0
    first_success = None
    while successes < 4:
        before = await registers.read("STATUS") >> bit & 1
        result = await bench.apb.transfer(address, write=False, expect_error=None, idle_cycles=0)
        after = await registers.read("STATUS") >> bit & 1
        if before:
            assert not result.error, f"window read after init done ended with PSLVERR at cycle {result.cycle}"
        if not result.error:
            assert after, "window read succeeded while STATUS still shows initialization"
            first_success = first_success or result.cycle
            successes += 1
        elif first_success is not None:
            raise AssertionError(f"window read failed at cycle {result.cycle} after succeeding "
                                 f"at cycle {first_success}")
        assert bench.clock.cycle < 200_000, "initialization did not end within 200,000 cycles"
    dut._log.info("first window read after initialization at cycle %d", first_success)


@cocotb.test()
async def input_beat_in_first_cycle_after_reset(dut):
    """A header beat presented from the first cycle after rst_ni rises is not taken
    while the block initializes."""
    bench = Bench(dut, seed=23)
    bench.start()
    await bench.clock.assert_reset()
    await bench.clock.cycles(8)
    packet = PacketStream(beams=1, channels=64, span=8, seed=1).ordered(1)[0]
    header, _ = packet.beats()[0]

    # Present the beat from the release edge on, polling STATUS beside it
    await bench.clock.release_reset()
    dut.s_axis_tvalid_i.value = 1
    dut.s_axis_tdata_i.value = header
    dut.s_axis_tlast_i.value = 0
    state = {"done": False, "cycles": 0}

    async def poll():
        await bench.wait_init(poll=4)
        state["done"] = True

    cocotb.start_soon(poll())
    opened = None
    while not state["done"]:
        await ReadOnly()
        if opened is None and value_of(dut.s_axis_tready_o):
            opened = bench.clock.cycle
        state["cycles"] += 1
        await FallingEdge(dut.clk_i)

    # Allow the port to open within one STATUS poll before the read that showed init done
    assert opened is None or opened >= bench.clock.cycle - POLL_SLACK, \
        f"s_axis_tready_o rose at cycle {opened}, before initialization ended"
    dut._log.info("beat held off for %d cycles until initialization ended", state["cycles"])
    dut.s_axis_tvalid_i.value = 0
    assert state["cycles"] > 1

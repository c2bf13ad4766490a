"""Reset from unknown state"""

import os

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

CLOCK_PERIOD_PS = 1666
RESET_CYCLES = 4
CHECK_CYCLES = 32


def unknown(handle):
    """Return True when any bit of a signal is X or Z."""
    return not handle.value.is_resolvable


def unknown_controls(dut, names):
    return [name for name in names if unknown(getattr(dut, name))]


@cocotb.test()
async def reset_from_unknown(dut):
    """Hold every input known, pulse the reset and check the control outputs after it."""
    inputs = os.environ["NSP_GATE_INPUTS"].split(",")
    controls = os.environ["NSP_GATE_CONTROLS"].split(",")

    # Drive idle inputs and leave the reset released, so the flops keep their unknown state
    dut.rst_ni.value = 1
    for name in inputs:
        getattr(dut, name).value = 0
    await Timer(1, unit="ps")
    await ReadOnly()
    start = unknown_controls(dut, controls)
    dut._log.info("%d of %d control outputs unknown before reset", len(start), len(controls))
    assert start, "every control output was known before reset, so the start state was not X"

    # Assert the reset, then start the clock
    await Timer(CLOCK_PERIOD_PS // 4, unit="ps")
    dut.rst_ni.value = 0
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_PERIOD_PS, unit="ps").start(start_high=False))
    for _ in range(RESET_CYCLES):
        await FallingEdge(dut.clk_i)
    await ReadOnly()
    during = unknown_controls(dut, controls)
    dut._log.info("%d control outputs unknown in reset: %s", len(during), " ".join(during))

    # Release the reset and check every cycle after it
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    for cycle in range(1, CHECK_CYCLES + 1):
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        after = unknown_controls(dut, controls)
        assert not after, f"cycle {cycle} after reset: unknown {' '.join(after)}"
    dut._log.info("all %d control outputs known for %d cycles after reset", len(controls),
                  CHECK_CYCLES)

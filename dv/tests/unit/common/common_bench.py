"""Helpers shared by the common library benches."""

import os
import pathlib
import random

import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import nsp_sim

TEST_DIR = pathlib.Path(__file__).resolve().parent


def library_sources():
    """Return the library files and the macro models in compile order."""
    paths = []
    for listing in ("common.f", "common_sim.f"):
        for line in (nsp_sim.ROOT / "rtl" / listing).read_text().splitlines():
            if line.strip():
                paths.append(nsp_sim.ROOT / line.strip())
    return paths


def run_bench(name, toplevel, test_module, parameters=None, seed=1, public=False, testcase=None,
              extra_sources=()):
    """Build one configuration of a library module in build/sim/common_<name> and run it."""
    nsp_sim.run(
        name=f"common_{name}",
        toplevel=toplevel,
        sources=library_sources() + [TEST_DIR / path for path in extra_sources],
        test_module=test_module,
        test_dir=TEST_DIR,
        parameters=parameters,
        seed=seed,
        public=public,
        testcase=testcase,
    )


async def start(dut, reset=True, cycles=3):
    """Hold the active-low reset, start a 10 ns clock, then release the reset.

    The reset and clock are written at once, before the first evaluation, because random start
    values with the reset high would let time-zero assertions see unreset state.
    """
    dut.clk_i.value = Immediate(0)
    if reset:
        dut.rst_ni.value = Immediate(0)
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
    if reset:
        for _ in range(cycles):
            await RisingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1


def bench_random(stream):
    """Return a generator for one stimulus stream, shifted by NSP_TEST_SEED when it is set."""
    return random.Random(stream + 1000 * int(os.environ.get("NSP_TEST_SEED", "0")))


def value(signal):
    """Read a signal of one or more bits as an unsigned integer."""
    return int(signal.value)

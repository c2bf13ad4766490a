"""Ingest counter store: increments from several sources and host reads against a dictionary."""

import pathlib
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

HERE = pathlib.Path(__file__).resolve().parent

# Reduced-build field widths
BEAM_W = 2
INDEX_W = 8
AMOUNT_W = 11
EVENT_W = BEAM_W + INDEX_W + AMOUNT_W
SOURCES = 3
KEPT = 11


def event_word(beam, index, amount):
    return (beam << (INDEX_W + AMOUNT_W)) | (index << AMOUNT_W) | amount


def read_word(beam, index):
    return (1 << (BEAM_W + INDEX_W)) | (beam << INDEX_W) | index


async def reset(dut):
    dut.rst_ni.value = 0
    dut.init_i.value = 0
    dut.count_valid_i.value = 0
    dut.count_i.value = 0
    dut.counter_read_i.value = 0
    await ClockCycles(dut.clk_i, 3)
    dut.rst_ni.value = 1
    dut.init_i.value = 1
    await RisingEdge(dut.clk_i)
    dut.init_i.value = 0
    for _ in range(1000):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        if int(dut.init_done_o.value):
            await RisingEdge(dut.clk_i)
            return
    raise AssertionError("counter clear never finished")


async def read(dut, beam, index):
    """Read one counter and check that the answer appears in exactly one cycle."""
    dut.counter_read_i.value = read_word(beam, index)
    await RisingEdge(dut.clk_i)
    dut.counter_read_i.value = 0
    await ReadOnly()
    assert int(dut.counter_data_o.value) == 0
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    value = int(dut.counter_data_o.value)
    await RisingEdge(dut.clk_i)
    await ReadOnly()
    assert int(dut.counter_data_o.value) == 0
    await RisingEdge(dut.clk_i)
    return value


@cocotb.test()
async def increments_and_reads(dut):
    """Back-to-back increments of the same counters from every source, with reads in between."""
    cocotb.start_soon(Clock(dut.clk_i, 2, unit="ns").start())
    rng = random.Random(21)
    await reset(dut)
    expected = {}
    held = [None] * SOURCES
    cycle = 0
    while cycle < 4000 or any(event is not None for event in held):
        # Offer a new event on each idle source, mostly to a few hot counters
        for source in range(SOURCES):
            if cycle < 4000 and held[source] is None and rng.random() < 0.8:
                beam = rng.choice([0, 0, 1, 3])
                index = rng.choice([0, 1, 1, 6, rng.randrange(KEPT)])
                held[source] = (beam, index, rng.randrange(1, 1 << AMOUNT_W))
        valid = 0
        data = 0
        for source, event in enumerate(held):
            if event is not None:
                valid |= 1 << source
                data |= event_word(*event) << (EVENT_W * source)
        dut.count_valid_i.value = valid
        dut.count_i.value = data
        host = rng.random() < 0.1
        if host:
            dut.counter_read_i.value = read_word(rng.randrange(4), rng.randrange(16))
        await ReadOnly()
        ready = int(dut.count_ready_o.value)
        assert not (host and ready), "an increment was taken during a host read"
        await RisingEdge(dut.clk_i)
        dut.counter_read_i.value = 0
        for source in range(SOURCES):
            if ready >> source & 1:
                beam, index, amount = held[source]
                expected[(beam, index)] = (expected.get((beam, index), 0) + amount) & 0xFFFFFFFF
                held[source] = None
        cycle += 1
        if cycle % 1000 == 0:
            dut._log.info("%d cycles, %d counters touched", cycle, len(expected))
    dut.count_valid_i.value = 0
    await ClockCycles(dut.clk_i, 5)
    for beam in range(4):
        for index in range(16):
            value = await read(dut, beam, index)
            want = expected.get((beam, index), 0) if index < KEPT else 0
            assert value == want, f"beam {beam} index {index}: got {value}, want {want}"
    dut._log.info("all counters match")


def test_ingest_counters():
    import nsp_sim
    sources = nsp_sim.rtl("ingest/nsp_ingest_pkg.sv", "ingest/nsp_ingest_counters.sv")
    sources = nsp_sim.rtl("common/nsp_ram_pkg.sv", "common/nsp_ram_1r1w.sv",
                          "common/nsp_init_walk.sv") + sources
    nsp_sim.run(name="ingest_counters", toplevel="nsp_ingest_counters", sources=sources,
                test_module="test_ingest_counters", test_dir=HERE)

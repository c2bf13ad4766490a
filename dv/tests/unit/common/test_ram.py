"""RAM wrappers against a Python dictionary."""

import os

import cocotb
import pytest
from cocotb.handle import Immediate
from cocotb.triggers import FallingEdge

from common_bench import bench_random, run_bench, start, value


def check_structure(dut):
    """Check that the wrapper chose flops or macros as the test case expects."""
    expected = os.environ["NSP_RAM_IMPL"]
    present = "gen_macro" if expected == "macro" else "gen_flops"
    assert hasattr(dut, present), f"wrapper has no {present} block"
    dut._log.info("implementation: %s", expected)


@cocotb.test()
async def ram_1rw(dut):
    """Random reads and writes; read data one cycle after the request."""
    check_structure(dut)
    width = len(dut.wdata_i)
    depth = int(os.environ["NSP_RAM_DEPTH"])
    rng = bench_random(21)
    dut.req_i.value = Immediate(0)
    dut.broadcast_i.value = Immediate(0)
    await start(dut)
    row_words = value(dut.row_last_o) + 1
    contents = {}
    pending = None
    reads = 0
    hot = [rng.randrange(depth) for _ in range(8)]
    for cycle in range(6000):
        await FallingEdge(dut.clk_i)
        if pending is not None:
            address, want = pending
            got = value(dut.rdata_o)
            assert got == want, \
                f"cycle {cycle}: address {address} read {got:#x}, expected {want:#x}"
            reads += 1
        pending = None
        request = rng.random() < 0.8
        write = rng.random() < (0.6 if cycle < 1000 else 0.4)
        address = rng.choice(hot) if rng.random() < 0.3 else rng.randrange(depth)
        data = rng.getrandbits(width)
        broadcast = write and rng.random() < 0.05
        if broadcast:
            address %= row_words
        dut.req_i.value = int(request)
        dut.write_i.value = int(write)
        dut.broadcast_i.value = int(broadcast)
        dut.addr_i.value = address
        dut.wdata_i.value = data
        if request and write and broadcast and row_words < depth:
            for target in range(address, depth, row_words):
                contents[target] = data
        elif request and write:
            contents[address] = data
        elif request and address in contents:
            pending = (address, contents[address])
        if cycle % 2000 == 0:
            dut._log.info("cycle %d: %d words written, %d reads checked",
                          cycle, len(contents), reads)
    assert reads > 1000, f"only {reads} reads checked"
    dut._log.info("checked %d reads over %d words", reads, len(contents))


@cocotb.test()
async def ram_1r1w(dut):
    """Random reads and writes on both ports, including reads of the word being written."""
    check_structure(dut)
    width = len(dut.write_data_i)
    depth = int(os.environ["NSP_RAM_DEPTH"])
    rng = bench_random(22)
    dut.write_i.value = Immediate(0)
    dut.read_i.value = Immediate(0)
    await start(dut)
    contents = {}
    pending = None
    reads = 0
    collisions = 0
    for cycle in range(6000):
        await FallingEdge(dut.clk_i)
        if pending is not None:
            address, want = pending
            got = value(dut.read_data_o)
            assert got == want, \
                f"cycle {cycle}: address {address} read {got:#x}, expected {want:#x}"
            reads += 1
        pending = None
        write = rng.random() < 0.5
        read = rng.random() < 0.7
        write_address = rng.randrange(depth)
        read_address = write_address if rng.random() < 0.2 else rng.randrange(depth)
        data = rng.getrandbits(width)
        dut.write_i.value = int(write)
        dut.write_addr_i.value = write_address
        dut.write_data_i.value = data
        dut.read_i.value = int(read)
        dut.read_addr_i.value = read_address
        if read and read_address in contents:
            pending = (read_address, contents[read_address])
            if write and write_address == read_address:
                collisions += 1
        if write:
            contents[write_address] = data
        if cycle % 2000 == 0:
            dut._log.info("cycle %d: %d words written, %d reads checked",
                          cycle, len(contents), reads)
    assert reads > 1000 and collisions > 50, f"{reads} reads, {collisions} collisions"
    dut._log.info("checked %d reads, %d of them against a same-cycle write", reads, collisions)


RAM_1RW_CASES = [
    ("ram_1rw_w32_d64", 32, 64, "flops"),
    ("ram_1rw_w72_d1000", 72, 1000, "macro"),
    ("ram_1rw_w200_d512", 200, 512, "macro"),
    ("ram_1rw_w39_d4096", 39, 4096, "macro"),
]


@pytest.mark.parametrize("name,width,depth,impl", RAM_1RW_CASES)
def test_ram_1rw(name, width, depth, impl, monkeypatch):
    monkeypatch.setenv("NSP_RAM_DEPTH", str(depth))
    monkeypatch.setenv("NSP_RAM_IMPL", impl)
    run_bench(name, "nsp_ram_1rw", "test_ram", parameters={"Width": width, "Depth": depth},
              public=True, testcase="ram_1rw")

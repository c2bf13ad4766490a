"""FIFO and skid buffer against a Python queue."""

import collections
import os
import random

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly

from common_bench import bench_random, run_bench, start, value


class Stream:
    """Drive random traffic through a valid/ready buffer and check order and contents."""

    def __init__(self, dut, width, has_flush):
        self.dut = dut
        self.width = width
        self.has_flush = has_flush
        self.expected = collections.deque()
        self.sent = 0
        self.received = 0
        self.next_data = random.getrandbits(width)

    def idle(self):
        self.dut.in_valid_i.value = 0
        self.dut.out_ready_i.value = 0
        if self.has_flush:
            self.dut.flush_i.value = 0

    async def cycles(self, count, in_rate, out_rate, flush_rate=0.0, depth=None):
        dut = self.dut
        for _ in range(count):
            await FallingEdge(dut.clk_i)
            in_valid = random.random() < in_rate
            out_ready = random.random() < out_rate
            flush = self.has_flush and random.random() < flush_rate
            dut.in_valid_i.value = int(in_valid)
            dut.in_data_i.value = self.next_data
            dut.out_ready_i.value = int(out_ready)
            if self.has_flush:
                dut.flush_i.value = int(flush)
            await ReadOnly()
            in_ready = value(dut.in_ready_o)
            out_valid = value(dut.out_valid_o)
            if self.has_flush:
                level = value(dut.level_o)
                assert level == len(self.expected), f"level {level}, model {len(self.expected)}"
                assert in_ready == int(level < depth), f"in_ready {in_ready} at level {level}"
            if out_valid and out_ready:
                assert self.expected, "output valid while the model queue is empty"
                got = value(dut.out_data_o)
                want = self.expected.popleft()
                assert got == want, f"data {got:#x}, expected {want:#x}"
                self.received += 1
            elif not self.has_flush:
                assert not out_valid or self.expected, "output valid while empty"
            if flush:
                self.expected.clear()
            elif in_valid and in_ready:
                self.expected.append(self.next_data)
                self.sent += 1
                self.next_data = random.getrandbits(self.width)


async def check_throughput(dut, stream, cycles, depth):
    """With both sides always ready, one item must pass every cycle after the pipeline fills."""
    before = stream.received
    await stream.cycles(cycles, 1.0, 1.0, 0.0, depth=depth)
    passed = stream.received - before
    assert passed >= cycles - 4, f"only {passed} items in {cycles} cycles"
    dut._log.info("full throughput: %d items in %d cycles", passed, cycles)


@cocotb.test()
async def fifo_random(dut):
    """Random back-pressure, flushes and a reset in mid-traffic."""
    width = len(dut.in_data_i)
    depth = int(os.environ.get("NSP_FIFO_DEPTH", "0"))
    random.seed(bench_random(11).getrandbits(32))
    has_flush = hasattr(dut, "flush_i")
    if has_flush:
        form = "gen_ram" if width * depth > 4096 else "gen_flops"
        assert hasattr(dut, form), f"FIFO of {width} x {depth} bits lacks {form}"
        dut._log.info("storage form: %s", form)
    stream = Stream(dut, width, has_flush)
    stream.idle()
    await start(dut)

    for phase, (in_rate, out_rate) in enumerate([(0.9, 0.3), (0.3, 0.9), (0.7, 0.7), (1.0, 1.0)]):
        await stream.cycles(1500, in_rate, out_rate, 0.0, depth=depth)
        dut._log.info("phase %d: sent %d received %d", phase, stream.sent, stream.received)

    await stream.cycles(2000, 0.8, 0.5, 0.01, depth=depth)
    dut._log.info("with flushes: sent %d received %d", stream.sent, stream.received)

    # Reset in mid-traffic and check the buffer comes back empty
    await stream.cycles(50, 1.0, 0.2, 0.0, depth=depth)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    stream.idle()
    await FallingEdge(dut.clk_i)
    await ReadOnly()
    assert value(dut.out_valid_o) == 0, "output valid during reset"
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    stream.expected.clear()
    await stream.cycles(2000, 0.6, 0.6, 0.0, depth=depth)
    dut._log.info("after reset: sent %d received %d", stream.sent, stream.received)

    # Drain, then measure throughput
    await stream.cycles(4 * max(depth, 2) + 20, 0.0, 1.0, depth=depth)
    assert not stream.expected, f"{len(stream.expected)} items never came out"
    await check_throughput(dut, stream, 200, depth)
    assert stream.received > 3000, "too little traffic passed"


FIFO_CASES = [
    ("fifo_w8_d2", 8, 2),
    ("fifo_w16_d5", 16, 5),
    ("fifo_w32_d16", 32, 16),
]


@pytest.mark.parametrize("name,width,depth", FIFO_CASES)
def test_fifo_sync(name, width, depth, monkeypatch):
    monkeypatch.setenv("NSP_FIFO_DEPTH", str(depth))
    run_bench(name, "nsp_fifo_sync", "test_fifo", parameters={"Width": width, "Depth": depth},
              public=True)

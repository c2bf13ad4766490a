"""Reset synchronizer and memory beat layouts."""


import cocotb
from cocotb.clock import Clock
from cocotb.handle import Immediate
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from common_bench import bench_random, run_bench, value


@cocotb.test()
async def reset_sync(dut):
    """Reset asserts without a clock edge and releases on the second rising edge."""
    dut.clk_i.value = Immediate(0)
    dut.rst_ni.value = Immediate(0)
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start(start_high=False))
    for trial in range(20):
        await RisingEdge(dut.clk_i)
        await Timer(2 + trial % 6, unit="ns")
        dut.rst_ni.value = 1
        edges = 0
        while True:
            await RisingEdge(dut.clk_i)
            edges += 1
            await ReadOnly()
            if value(dut.rst_no):
                break
            assert edges < 5, "reset never released"
        assert edges == 2, f"released after {edges} edges"
        hold = 1 + trial % 4
        for _ in range(hold):
            await RisingEdge(dut.clk_i)
        await Timer(1 + trial % 7, unit="ns")
        dut.rst_ni.value = 0
        await Timer(1, unit="ps")
        await ReadOnly()
        assert value(dut.rst_no) == 0, "reset did not assert at once"
        if trial % 5 == 0:
            dut._log.info("trial %d: asserted at once, released after two edges", trial)
    dut._log.info("20 assert and release cycles checked")


def word_layout(values, width, base=0):
    """Pack values at consecutive fields of `width` bits from bit `base`."""
    return sum(v << (base + width * i) for i, v in enumerate(values))


@cocotb.test()
async def beat_layouts(dut):
    """Pack and unpack the level-0 far beat against the documented bit positions."""
    rng = bench_random(71)
    for trial in range(200):
        level0 = [[rng.getrandbits(16) for _ in range(8)] for _ in range(3)]
        level0_counts = [rng.getrandbits(18) for _ in range(3)]
        beat = rng.getrandbits(448)

        # Row r word k sits at bit 16 (words_per_row r + k)
        dut.level0_samples_i.value = sum(level0[r][k] << (16 * (8 * r + k))
                                         for r in range(3) for k in range(8))
        dut.level0_counts_i.value = word_layout(level0_counts, 18)
        dut.beat_i.value = beat
        await Timer(1, unit="ns")

        want0 = word_layout([w for row in level0 for w in row], 16)
        want0 |= word_layout(level0_counts, 18, 384)
        assert value(dut.level0_beat_o) == want0, "level-0 beat layout"

        words = [(beat >> (16 * i)) & 0xFFFF for i in range(24)]
        assert value(dut.level0_samples_o) == word_layout(words, 16)
        tail_counts = [(beat >> (384 + 18 * i)) & 0x3FFFF for i in range(3)]
        assert value(dut.level0_counts_o) == word_layout(tail_counts, 18)
        if trial % 50 == 0:
            dut._log.info("trial %d: all beat layouts match", trial)
    dut._log.info("200 random beats packed and unpacked")


def test_reset_sync():
    run_bench("reset_sync", "nsp_reset_sync", "test_misc", testcase="reset_sync")


def test_beat_layouts():
    run_bench("beat_pkg", "nsp_beat_pkg_probe", "test_misc", testcase="beat_layouts",
              extra_sources=["nsp_beat_pkg_probe.sv"])

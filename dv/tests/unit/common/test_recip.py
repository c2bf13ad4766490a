"""Reciprocal and reciprocal square root pipelines against Python math."""

import collections
import math
import os

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly

from common_bench import bench_random, run_bench, start, value

ERROR_LIMIT = 2.0 ** -12


def stimulus(in_width, rng):
    """Every value below 2^16, every power of two, and random wide values."""
    values = list(range(0, 1 << min(16, in_width)))
    values += [1 << bit for bit in range(in_width)]
    values += [(1 << bit) - 1 for bit in range(1, in_width + 1)]
    values += [rng.getrandbits(in_width) for _ in range(20000)]
    return values


async def run_pipeline(dut, function, latency):
    in_width = len(dut.in_data_i)
    out_width = len(dut.out_mant_o)
    tag_width = len(dut.in_tag_i)
    rng = bench_random(51)
    values = stimulus(in_width, rng)
    dut.in_valid_i.value = 0
    await start(dut)
    expected = collections.deque()
    worst = 0.0
    worst_input = None
    checked = 0
    cycle = 0
    index = 0
    while index < len(values) or expected:
        await FallingEdge(dut.clk_i)
        cycle += 1
        issue = index < len(values) and rng.random() < 0.9
        dut.in_valid_i.value = int(issue)
        if issue:
            x = values[index]
            tag = index % (1 << tag_width)
            dut.in_data_i.value = x
            dut.in_tag_i.value = tag
            expected.append((cycle, x, tag))
            index += 1
        await ReadOnly()
        if value(dut.out_valid_o):
            assert expected, "output without input"
            start_cycle, x, tag = expected.popleft()
            assert cycle - start_cycle == latency, \
                f"latency {cycle - start_cycle}, expected {latency}"
            assert value(dut.out_tag_o) == tag, "tag out of order"
            mant = value(dut.out_mant_o)
            exponent = value(dut.out_exp_o)
            zero = value(dut.out_zero_o)
            if x == 0:
                assert zero == 1 and mant == (1 << out_width) - 1 and exponent == 0, \
                    f"zero input gave mant {mant:#x} exp {exponent} zero {zero}"
            else:
                assert zero == 0, f"zero flag for input {x}"
                assert (1 << (out_width - 2)) <= mant <= (1 << (out_width - 1)), \
                    f"mantissa {mant:#x} out of range for input {x}"
                result = mant * 2.0 ** -(out_width - 1) * 2.0 ** -exponent
                error = abs(result / function(x) - 1.0)
                if error > worst:
                    worst, worst_input = error, x
                assert error < ERROR_LIMIT, f"input {x}: result {result}, error {error:.3e}"
            checked += 1
            if checked % 20000 == 0:
                dut._log.info("%d results checked, worst relative error %.3e", checked, worst)
        else:
            assert not expected or cycle - expected[0][0] < latency, "result missing at its latency"
    dut._log.info("%d results checked, worst relative error %.3e (2^%.2f) at input %s",
                  checked, worst, math.log2(worst), worst_input)


@cocotb.test()
async def reciprocal(dut):
    """1/x for every input below 2^16 and random wide inputs."""
    await run_pipeline(dut, lambda x: 1.0 / x, int(os.environ["NSP_PIPE_LATENCY"]))


@cocotb.test()
async def inverse_root(dut):
    """1/sqrt(x) for every input below 2^16 and random wide inputs."""
    await run_pipeline(dut, lambda x: 1.0 / math.sqrt(x), int(os.environ["NSP_PIPE_LATENCY"]))


RECIP_CASES = [
    ("recip_in32", 32),
    ("recip_in12", 12),
]


@pytest.mark.parametrize("name,in_width", RECIP_CASES)
def test_recip(name, in_width, monkeypatch):
    monkeypatch.setenv("NSP_PIPE_LATENCY", "8")
    run_bench(name, "nsp_recip", "test_recip", parameters={"InW": in_width, "OutW": 16, "TagW": 8},
              testcase="reciprocal")

"""Reciprocal square root pipeline against Python math, with the reciprocal bench."""

import pytest

from common_bench import run_bench

RSQRT_CASES = [
    ("rsqrt_in32", 32),
    ("rsqrt_in13", 13),
]


@pytest.mark.parametrize("name,in_width", RSQRT_CASES)
def test_rsqrt(name, in_width, monkeypatch):
    monkeypatch.setenv("NSP_PIPE_LATENCY", "10")
    run_bench(name, "nsp_rsqrt", "test_recip", parameters={"InW": in_width, "OutW": 16, "TagW": 8},
              testcase="inverse_root")

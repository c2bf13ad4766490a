"""Skid buffer against a Python queue, with the FIFO bench."""

from common_bench import run_bench


def test_skid_buffer():
    run_bench("skid_w24", "nsp_skid_buffer", "test_fifo", parameters={"Width": 24})

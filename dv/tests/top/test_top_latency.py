"""nsp_top trigger latency"""

import pytest

from topbuild import run_top


def test_top_latency():
    run_top("tb_latency", testcase="latency_every_position")


@pytest.mark.long
@pytest.mark.xfail(strict=True, reason="with the fitted plans the model's level-0 triggers of "
                   "these pulses at 256 channels complete at positions 2, 3, 4, 5 and 7 only, so "
                   "the case stops at its check that every position is reached")
def test_top_latency_short_window():
    run_top("tb_latency", testcase="latency_short_window")

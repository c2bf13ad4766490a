"""nsp_top trigger latency"""

import pytest

from topbuild import run_top


def test_top_latency():
    run_top("tb_latency", testcase="latency_every_position")


@pytest.mark.long
def test_top_latency_short_window():
    run_top("tb_latency", testcase="latency_short_window")

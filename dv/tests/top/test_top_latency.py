"""nsp_top trigger latency"""

import pytest

from topbuild import run_top


@pytest.mark.xfail(strict=True, reason="at two beams of 64 channels the reorder window's 16 slots "
                   "last four input intervals, so a sender on the worst case of the input "
                   "schedule delivers a grain's last packet five intervals after the grain, and "
                   "triggers leave up to 18.99 intervals after their sample against 16")
def test_top_latency():
    run_top("tb_latency", testcase="latency_every_position")


@pytest.mark.long
def test_top_latency_short_window():
    run_top("tb_latency", testcase="latency_short_window")

"""nsp_top ingest counters across the bring-up"""

import pytest

from topbuild import run_top


@pytest.mark.parametrize("case", ["counts_after_geometry_change", "counts_in_reset_geometry"])
def test_top_bringup_counts(case):
    run_top("tb_bringup_counts", testcase=case)

"""Run the nsp_fdmt_far_items unit tests on the reduced build"""

import pathlib

import pytest

from nsp_sim import ROOT, run

HERE = pathlib.Path(__file__).resolve().parent
TESTS = ["back_to_back_levels", "full_and_empty", "poisoned_words", "reset_mid_item"]


def sources():
    files = []
    for listing in ("common.f", "common_sim.f", "far.f"):
        for line in (ROOT / "rtl" / listing).read_text().split():
            if line.endswith(".sv"):
                files.append(ROOT / line)
    return files


@pytest.mark.parametrize("testcase", TESTS)
def test_far_items(testcase):
    run("far_items_unit", "nsp_fdmt_far_items", sources(), "items_tests", HERE,
        testcase=testcase)

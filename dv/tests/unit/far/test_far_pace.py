"""Run the far engine against a sink at the boxcar's pace on the reduced build"""

import pathlib

from nsp_sim import ROOT, run

HERE = pathlib.Path(__file__).resolve().parent


def sources():
    files = []
    for listing in ("common.f", "common_sim.f", "far.f"):
        for line in (ROOT / "rtl" / listing).read_text().split():
            if line.endswith(".sv"):
                files.append(ROOT / line)
    return files


def test_far_pace_direct():
    run("far_unit", "nsp_fdmt_far", sources(), "pace_tests", HERE, testcase="boxcar_pace_direct")


def test_far_pace_buffered():
    run("far_items_bench", "nsp_far_items_bench", sources() + [HERE / "nsp_far_items_bench.sv"],
        "pace_tests", HERE, testcase="boxcar_pace_buffered")

"""Run the nsp_boxcar unit tests on the reduced build"""

import pathlib

import pytest

from nsp_sim import ROOT, run

HERE = pathlib.Path(__file__).resolve().parent
TESTS = ["levels_and_widths", "noise_hit_rate", "dropout_and_min_count", "partial_dropouts",
         "mid_run_prime", "settle_spans", "before_prime_start", "poisoned_beats", "long_latency",
         "sustained_level0",
         "root_rate",
         "reset_in_traffic", "scrub_walk",
         "lost_record_level1", "record_loss_span", "rejoin_wide_widths", "prefix_wrap",
         pytest.param("prefix_wrap_all_levels", marks=pytest.mark.long)]


def sources():
    files = []
    for listing in ("common.f", "common_sim.f", "boxcar.f"):
        for line in (ROOT / "rtl" / listing).read_text().split():
            if line.endswith(".sv"):
                files.append(ROOT / line)
    return files


@pytest.mark.parametrize("testcase", TESTS)
def test_boxcar(testcase):
    run("boxcar_unit", "nsp_boxcar", sources(), "boxcar_tests", HERE, testcase=testcase)

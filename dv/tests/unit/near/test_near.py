"""Near engine unit tests on the reduced build."""

import pathlib

import pytest

import nsp_sim

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[3]


def sources():
    """Return the common library, its simulation models and the near engine's files."""
    files = []
    for listing in ("rtl/common.f", "rtl/common_sim.f", "rtl/near.f"):
        for line in (ROOT / listing).read_text().splitlines():
            line = line.strip()
            if line and not line.startswith(("//", "+", "-")):
                files.append(ROOT / line)
    return files


CASES = ["level0_small", "levels_two_beams", "deep_lags", "wide_band", "header_only",
         "reset_mid_item", "uncorrectable_history"]


@pytest.mark.parametrize("case", CASES)
def test_near(case):
    public = case == "uncorrectable_history"
    nsp_sim.run("near_public" if public else "near_reduced", "nsp_fdmt_near", sources(),
                "near_tests", HERE, parameters={"LevelWordsLog2": 13, "LevelSlotsLog2": 12}, reduced=True,
                testcase=case, public=public)

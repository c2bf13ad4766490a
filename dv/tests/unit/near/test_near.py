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


# History words and pointer words per level, a quarter of the reduced build's
HISTORY_SIZES = {"Level0Words": 1 << 13, "Level1Words": 3 << 11, "Level2Words": 3 << 11,
                 "Level0Slots": 1 << 12, "Level1Slots": 3 << 10, "Level2Slots": 3 << 10}

# History sizes that are neither powers of two nor three times one, as the full build's are
ROW_SIZES = {"Level0Words": 5 << 11, "Level1Words": 7 << 10, "Level2Words": 7 << 10,
             "Level0Slots": 5 << 10, "Level1Slots": 7 << 9, "Level2Slots": 7 << 9}

CASES = ["level0_small", "levels_two_beams", "deep_lags", "wide_band", "reduced_sizes",
         "header_only", "reset_mid_item", "uncorrectable_history", "before_prime_start",
         pytest.param("full_rate", marks=pytest.mark.xfail(
             strict=True, reason="pairs form only within one visit, so about 1.85 rows leave "
             "per token and the steady state reaches about 14 row-samples a cycle"))]


def run_case(case):
    public = case == "uncorrectable_history"
    print(f"running near_tests.{case}", flush=True)
    nsp_sim.run("near_public" if public else "near_reduced", "nsp_fdmt_near", sources(),
                "near_tests", HERE, parameters=HISTORY_SIZES,
                reduced=True, testcase=case, public=public)


@pytest.mark.parametrize("case", CASES)
def test_near(case):
    run_case(case)


@pytest.mark.parametrize("case", ["levels_two_beams", "deep_lags"])
def test_near_row_sizes(case):
    print(f"running near_tests.{case} with history sizes in whole rows", flush=True)
    nsp_sim.run("near_row_sizes", "nsp_fdmt_near", sources(), "near_tests", HERE,
                parameters=ROW_SIZES, reduced=True, testcase=case)

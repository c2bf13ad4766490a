"""Run the nsp_cluster unit tests on the reduced build"""

import pathlib

import pytest

from nsp_sim import ROOT, run

HERE = pathlib.Path(__file__).resolve().parent
LEVEL_TIES = ("on equal S/N, width code, sweep and time the block keeps the hit it took first "
              "as the peak: beam 1's level-1 hit (row 10, sample 0, width 0, S/N 900) stays "
              "the peak when the level-0 hit (row 20, sample 1, width 1) joins, where Search "
              "gives the lower level")
TIME_WRAP = ("the block compares times without the wrap at 2^35: level-0 hits at grains "
             "2^32 - 2 to 1 on row 30, 8 samples apart with LINK_TIME 8, give a first candidate "
             "of the two hits after the wrap (time 4 to 12), where Search gives one cluster of "
             "four from time 2^35 - 12 to 12")
TESTS = ["single_hits", "across_items_and_levels", "merges", "three_way_merge", "table_overflow",
         "flush", "epoch_fewer_beams", "trigger_once", "hit_storm", "back_pressure",
         "reset_in_traffic", "table_errors", "unseen_levels", "returning_beam",
         pytest.param("level_ties", marks=pytest.mark.xfail(strict=True, reason=LEVEL_TIES)),
         "return_after_flush",
         pytest.param("time_wrap", marks=pytest.mark.xfail(strict=True, reason=TIME_WRAP)),
         "trigger_event_fields", "lost_triggered_cluster"]


def sources():
    files = []
    for listing in ("common.f", "common_sim.f", "cluster.f"):
        for line in (ROOT / "rtl" / listing).read_text().split():
            if line.endswith(".sv"):
                files.append(ROOT / line)
    return files


@pytest.mark.parametrize("testcase", TESTS)
def test_cluster(testcase):
    run("cluster_unit", "nsp_cluster", sources(), "cluster_tests", HERE, testcase=testcase)


@pytest.mark.parametrize("seed", [1, 2, 3])
def test_cluster_random_state(seed):
    run("cluster_unit", "nsp_cluster", sources(), "cluster_tests", HERE, seed=seed,
        testcase="random_initial_state")


@pytest.mark.parametrize("seed", [11, 12, 13, 14, 15])
def test_cluster_random_stress(seed):
    run("cluster_unit", "nsp_cluster", sources(), "cluster_tests", HERE, seed=seed,
        testcase="random_stress")

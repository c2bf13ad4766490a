"""Run the nsp_cluster unit tests on the reduced build"""

import pathlib

import pytest

from nsp_sim import ROOT, run

HERE = pathlib.Path(__file__).resolve().parent
TESTS = ["single_hits", "across_items_and_levels", "merges", "three_way_merge", "table_overflow",
         "flush", "epoch_fewer_beams", "trigger_once", "hit_storm", "back_pressure",
         "reset_in_traffic", "table_errors", "unseen_levels", "returning_beam",
         "level_ties", "return_after_flush", "time_wrap",
         "trigger_event_fields", "lost_triggered_cluster"]
PROGRESS_TESTS = ["aged_progress", "aged_progress_wrap", "pause_under_half", "short_pause",
                  "earlier_restart", "unseen_levels_at_flush"]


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


@pytest.mark.parametrize("testcase", PROGRESS_TESTS)
def test_cluster_progress(testcase):
    run("cluster_unit", "nsp_cluster", sources(), "progress_tests", HERE, testcase=testcase)


@pytest.mark.parametrize("seed", [21, 22, 23])
def test_cluster_progress_random(seed):
    run("cluster_unit", "nsp_cluster", sources(), "progress_tests", HERE, seed=seed,
        testcase="random_pauses")


@pytest.mark.parametrize("seed", [1, 2, 3])
def test_cluster_random_state(seed):
    run("cluster_unit", "nsp_cluster", sources(), "cluster_tests", HERE, seed=seed,
        testcase="random_initial_state")


@pytest.mark.parametrize("seed", [11, 12, 13, 14, 15])
def test_cluster_random_stress(seed):
    run("cluster_unit", "nsp_cluster", sources(), "cluster_tests", HERE, seed=seed,
        testcase="random_stress")

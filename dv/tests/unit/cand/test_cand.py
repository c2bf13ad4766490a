"""Run the nsp_cand unit tests on the reduced build"""

import pathlib

import pytest

from nsp_sim import ROOT, run

HERE = pathlib.Path(__file__).resolve().parent
TESTS = ["descriptors_random", "ring_full_burst", "ring_retry_recovers", "ring_fault_and_clear",
         "trigger_holdoff", "trigger_epochs", "trigger_wrap_pair", "trigger_wrap_held",
         "trigger_wrap_end", "trigger_wrap_beams", "trigger_wrap_random", "trigger_backpressure",
         "event_queues_overflow", "reset_in_traffic", "holdoff_lapse_forward",
         "holdoff_lapse_quiet_beam", "holdoff_ends_across_progress", "holdoff_window_edges",
         "holdoff_backward_move", "holdoff_decision_passed", "holdoff_after_reset",
         "holdoff_lapse_random"]


def sources():
    files = []
    for listing in ("common.f", "common_sim.f", "cand.f"):
        for line in (ROOT / "rtl" / listing).read_text().split():
            if line.endswith(".sv"):
                files.append(ROOT / line)
    return files


@pytest.mark.parametrize("testcase", TESTS)
def test_cand(testcase):
    run("cand_unit", "nsp_cand", sources(), "cand_tests", HERE, testcase=testcase)


@pytest.mark.parametrize("seed", [2, 3, 4])
@pytest.mark.parametrize("testcase", ["descriptors_random", "trigger_wrap_random",
                                      "reset_in_traffic", "holdoff_lapse_random"])
def test_cand_seeds(testcase, seed):
    run("cand_unit", "nsp_cand", sources(), "cand_tests", HERE, seed=seed, testcase=testcase)

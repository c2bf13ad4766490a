"""Run the nsp_fdmt_far unit tests on the reduced build"""

import pathlib

import pytest

from nsp_sim import ROOT, run

HERE = pathlib.Path(__file__).resolve().parent
TESTS = [
    "pass_through_64",
    "one_stage_level0",
    "two_stages_shift_saturation",
    "all_levels_prime_poison",
    "beatless_groups_pass_waiting_segment",
    "prime_across_grain_wrap",
    "three_stages_backpressure",
    "traffic_per_item",
    "throttled_memory",
    "reset_mid_item",
    "beat_after_reset",
    "stage_buffer_ecc",
    "stage_buffer_spans",
    "write_error_isolated",
    "slow_memory_count_beats",
    "history_read_tag_final",
    "history_read_tag_stored",
    "streaming_rate_ready",
    "streaming_rate_throttled",
    "pair_buffer_words",
    "reset_mid_pair",
]


def sources():
    files = []
    for listing in ("common.f", "common_sim.f", "far.f"):
        for line in (ROOT / "rtl" / listing).read_text().split():
            if line.endswith(".sv"):
                files.append(ROOT / line)
    return files


@pytest.mark.parametrize("testcase", TESTS)
def test_far(testcase):
    run("far_unit", "nsp_fdmt_far", sources(), "far_tests", HERE, testcase=testcase)

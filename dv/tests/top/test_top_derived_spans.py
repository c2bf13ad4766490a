"""nsp_top error spans of derived data"""

import pytest

import nsp_sim
from topbuild import HERE, file_list

# Each case runs its input twice, error-free and faulted, for 6 to 15 minutes
pytestmark = pytest.mark.long

NOISE_AFTER_SPAN = ("A zeroed item buffer row is a lagged item of count 0, whose skipped noise "
                    "update leaves the row's estimate changed after the logged span")


def run_span(testcase):
    print(f"building nsp_top and running tb_derived_spans.{testcase}", flush=True)
    sources = file_list() + file_list("rtl/common_sim.f")
    nsp_sim.run("top_fault", "nsp_top", sources, "tb_derived_spans", HERE, testcase=testcase,
                public=True)


def test_far_stage_buffer_input_word():
    run_span("far_stage_buffer_input_word")


def test_far_stage_buffer_merged_word():
    run_span("far_stage_buffer_merged_word")


def test_far_pair_buffer_word():
    run_span("far_pair_buffer_word")


@pytest.mark.xfail(strict=True, reason=NOISE_AFTER_SPAN)
def test_far_item_buffer_word():
    run_span("far_item_buffer_word")


def test_boxcar_record_word():
    run_span("boxcar_record_word")


def test_boxcar_tail_beat():
    run_span("boxcar_tail_beat")


def test_noise_lagged_prefix_beat():
    run_span("noise_lagged_prefix_beat")

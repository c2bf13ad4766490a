"""nsp_top far engine streaming, ring share and on-chip search state"""

import pytest

import nsp_sim
from topbuild import HERE, file_list


def run_case(module, testcase):
    print(f"building nsp_top and running {module}.{testcase}", flush=True)
    sources = file_list() + file_list("rtl/common_sim.f")
    nsp_sim.run("top_streaming", "nsp_top", sources, module, HERE, testcase=testcase,
                public=True)


def test_far_late_write_responses():
    run_case("tb_streaming", "late_write_responses")


@pytest.mark.long
def test_far_full_tag_pool():
    run_case("tb_streaming", "full_tag_pool")


def test_ring_share_in_candidate_burst():
    run_case("tb_census", "ring_share_in_candidate_burst")


def test_ring_fills_in_rfi_burst():
    run_case("tb_census", "ring_fills_in_rfi_burst")


def test_hits_across_quarantine_and_rejoin():
    run_case("tb_census", "hits_across_quarantine_and_rejoin")


def test_far_rejoin_reads_ahead():
    run_case("tb_streaming", "rejoin_reads_ahead")


def test_near_history_over_capacity():
    run_case("tb_buffers", "near_history_over_capacity")


def test_far_stalling_port():
    run_case("tb_streaming", "stalling_port")


@pytest.mark.long
def test_delay_change_under_traffic():
    run_case("tb_streaming", "delay_change_under_traffic")


@pytest.mark.long
def test_delay_doubling_barrier():
    run_case("tb_streaming", "delay_doubling_barrier")


@pytest.mark.long
def test_delay_halving_barrier():
    run_case("tb_streaming", "delay_halving_barrier")


def test_hits_after_reset_mid_item():
    run_case("tb_census", "hits_after_reset_mid_item")


def test_ring_burst_over_far_history():
    run_case("tb_streaming", "ring_burst_over_far_history")


def test_far_items_pace():
    run_case("tb_far_items", "far_pace_1024_channels")


def test_item_buffer_word_error():
    run_case("tb_far_items", "item_word_error")


def test_far_fetch_beatless_groups():
    run_case("tb_far_fetch", "beatless_groups")

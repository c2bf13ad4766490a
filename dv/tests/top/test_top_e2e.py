"""nsp_top end to end under traffic"""

import nsp_sim
from topbuild import HERE, file_list

BUILD = "top_e2e"


def run_e2e(testcase):
    print(f"building nsp_top in {BUILD} and running tb_e2e.{testcase}", flush=True)
    sources = file_list() + file_list("rtl/common_sim.f")
    nsp_sim.run(BUILD, "nsp_top", sources, "tb_e2e", HERE, testcase=testcase, public=True)


def test_trigger_backpressure():
    run_e2e("trigger_backpressure")


def test_beam_disabled_with_open_cluster():
    run_e2e("beam_disabled_with_open_cluster")


def test_memory_at_half_bandwidth():
    run_e2e("memory_at_half_bandwidth")


def test_reset_in_traffic_then_rerun():
    run_e2e("reset_in_traffic_then_rerun")


def test_first_cycle_after_init():
    run_e2e("first_cycle_after_init")


def test_plain_commit_with_open_cluster():
    run_e2e("plain_commit_with_open_cluster")


def test_plan_bank_and_shift_commit():
    run_e2e("plan_bank_and_shift_commit")


def test_plan_bank_busy():
    run_e2e("plan_bank_busy")


def test_mode_change_while_draining():
    print(f"building nsp_top in {BUILD} and running tb_mode_change", flush=True)
    sources = file_list() + file_list("rtl/common_sim.f")
    nsp_sim.run(BUILD, "nsp_top", sources, "tb_mode_change", HERE,
                testcase="mode_change_while_draining", public=True)


def test_data_base_moved():
    print(f"building nsp_top in {BUILD} and running tb_layout_commit", flush=True)
    sources = file_list() + file_list("rtl/common_sim.f")
    nsp_sim.run(BUILD, "nsp_top", sources, "tb_layout_commit", HERE,
                testcase="data_base_moved", public=True)

"""Commit check of the final plan entry in nsp_ctrl"""

import pathlib

import nsp_sim
from ctrl_bench import sources

HERE = pathlib.Path(__file__).resolve().parent


def test_plan_check():
    print("running nsp_ctrl test final_entry_check")
    nsp_sim.run("ctrl_plan_check", "nsp_ctrl", sources("common.f", "common_sim.f", "ctrl.f"),
                "plan_check_tests", HERE, testcase="final_entry_check")

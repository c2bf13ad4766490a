"""Commit check of the final plan entry in nsp_ctrl"""

import pathlib

import pytest

import nsp_sim
from ctrl_bench import sources

HERE = pathlib.Path(__file__).resolve().parent


@pytest.mark.xfail(strict=True, reason="nsp_ctrl does not check the final plan entry at a commit "
                   "yet, so a commit that enables a beam on a wrong plan is applied")
def test_plan_check():
    print("running nsp_ctrl test final_entry_check")
    nsp_sim.run("ctrl_plan_check", "nsp_ctrl", sources("common.f", "common_sim.f", "ctrl.f"),
                "plan_check_tests", HERE, testcase="final_entry_check")

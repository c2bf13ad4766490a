"""Commit checks of the final and extent plan entries in nsp_ctrl"""

import pathlib

import pytest

import nsp_sim
from ctrl_bench import sources

HERE = pathlib.Path(__file__).resolve().parent


@pytest.mark.parametrize("testcase", ["final_entry_check", "extent_check"])
def test_plan_check(testcase):
    print(f"running nsp_ctrl test {testcase}")
    nsp_sim.run("ctrl_plan_check", "nsp_ctrl", sources("common.f", "common_sim.f", "ctrl.f"),
                "plan_check_tests", HERE, testcase=testcase)


def test_plan_check_full_build():
    print("running nsp_ctrl test record_rule on the full build")
    nsp_sim.run("ctrl_plan_check_full", "nsp_ctrl", sources("common.f", "common_sim.f", "ctrl.f"),
                "plan_check_tests", HERE, testcase="record_rule", reduced=False)

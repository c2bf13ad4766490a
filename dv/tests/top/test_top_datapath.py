"""nsp_top main path against the model"""

import pytest

import nsp_sim
from topbuild import HERE, file_list

BUILD = "top_e2e"


def run_datapath(testcase):
    print(f"building nsp_top in {BUILD} and running tb_datapath.{testcase}", flush=True)
    sources = file_list() + file_list("rtl/common_sim.f")
    nsp_sim.run(BUILD, "nsp_top", sources, "tb_datapath", HERE, testcase=testcase, public=True)


def test_datapath_64_channels():
    run_datapath("channels_64_delay_64")


def test_datapath_256_channels():
    run_datapath("channels_256_delay_128")


def test_pulses_64_channels():
    run_datapath("pulses_64_channels")


@pytest.mark.long
def test_pulses_256_channels():
    run_datapath("pulses_256_channels")


@pytest.mark.long
def test_pulses_1024_channels():
    run_datapath("pulses_1024_channels")

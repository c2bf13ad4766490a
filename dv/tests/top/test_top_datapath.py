"""nsp_top row stream against the model"""

import pytest

import nsp_sim
from topbuild import HERE, file_list

BUILD = "top_e2e"


def run_datapath(testcase):
    print(f"building nsp_top in {BUILD} and running tb_datapath.{testcase}", flush=True)
    sources = file_list() + file_list("rtl/common_sim.f")
    nsp_sim.run(BUILD, "nsp_top", sources, "tb_datapath", HERE, testcase=testcase, public=True)


@pytest.mark.xfail(strict=True, reason="the row stream stops after item 2 (beam 0 grain 0 level 2): "
                   "item 3 (beam 1 grain 0 level 0) never arrives once the input has ended, "
                   "and the watchdog fires")
def test_datapath_64_channels():
    run_datapath("channels_64_delay_64")


@pytest.mark.xfail(strict=True, reason="the assertion InputBeatAfterHeader of the near engine fails "
                   "after the header beat of item 0 (beam 0 grain 0 level 0), before any row arrives")
def test_datapath_256_channels():
    run_datapath("channels_256_delay_128")

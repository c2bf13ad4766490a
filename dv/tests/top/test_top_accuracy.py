"""Reported S/N of the block against the model and the floating-point reference"""

import pytest

import nsp_sim
from nspmodel import accuracy
from topbuild import HERE, file_list

BUILD = "top_accuracy"


@pytest.mark.long
@pytest.mark.parametrize("name", accuracy.SETS)
def test_snr_sweep_block(name):
    print(f"building nsp_top in {BUILD} and running tb_accuracy.{name}", flush=True)
    sources = file_list() + file_list("rtl/common_sim.f")
    nsp_sim.run(BUILD, "nsp_top", sources, "tb_accuracy", HERE, testcase=name, public=True)

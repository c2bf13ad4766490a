"""Scaled rate case of make perf on the reduced build"""

import os

import pytest

import nsp_sim
from topbuild import DV, HERE, file_list


@pytest.mark.long
def test_top_perf_scaled(monkeypatch):
    monkeypatch.setenv("NSP_PERF_REDUCED", "1")
    monkeypatch.setenv("PYTHONPATH", os.pathsep.join([str(HERE), os.environ["PYTHONPATH"]]))
    print("building nsp_top and running tb_perf.perf_rate_scaled", flush=True)
    sources = file_list() + file_list("rtl/common_sim.f")
    nsp_sim.run("top_env", "nsp_top", sources, "tb_perf", DV / "perf",
                testcase="perf_rate_scaled", public=True)

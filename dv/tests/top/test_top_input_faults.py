"""nsp_top under input faults"""

import pytest

import nsp_sim
from topbuild import HERE, file_list

BUILD = "top_faults"
FAULTS = ["clean", "packet_loss", "duplicates", "late_packets", "crc_errors", "bad_headers",
          "stalled_beam"]


def run_faults(testcase):
    print(f"building nsp_top in {BUILD} and running tb_input_faults.{testcase}", flush=True)
    sources = file_list() + file_list("rtl/common_sim.f")
    nsp_sim.run(BUILD, "nsp_top", sources, "tb_input_faults", HERE, testcase=testcase,
                public=True)


@pytest.mark.parametrize("fault", FAULTS)
def test_input_fault_counters(fault):
    run_faults(fault)


def test_startup():
    run_faults("startup")


def test_stall_quarantine():
    run_faults("stall_quarantine")


@pytest.mark.parametrize("fault", FAULTS)
def test_input_fault_rows(fault):
    run_faults(f"{fault}_rows")

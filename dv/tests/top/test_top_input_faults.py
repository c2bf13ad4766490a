"""nsp_top under input faults"""

import pytest

import nsp_sim
from topbuild import HERE, file_list

BUILD = "top_faults"

# Cases that fail today, with the reason the check reports
FAILURES = {}


def run_faults(testcase):
    print(f"building nsp_top in {BUILD} and running tb_input_faults.{testcase}", flush=True)
    sources = file_list() + file_list("rtl/common_sim.f")
    nsp_sim.run(BUILD, "nsp_top", sources, "tb_input_faults", HERE, testcase=testcase,
                public=True)


def cases(names, failures):
    params = []
    for name in names:
        marks = [pytest.mark.xfail(strict=True, reason=failures[name])] if name in failures else []
        params.append(pytest.param(name, marks=marks))
    return params


def test_startup():
    run_faults("startup")


@pytest.mark.parametrize("fault", cases(("clean", "packet_loss", "duplicates", "late_packets",
                                         "crc_errors", "bad_headers", "stalled_beam"), FAILURES))
def test_input_faults(fault):
    run_faults(fault)


def test_stall_quarantine():
    run_faults("stall_quarantine")


def test_sequence_jump():
    run_faults("sequence_jump")


def test_log_overflow():
    run_faults("log_overflow")


# The deepest level-2 track spans 4D input samples, so the run needs 36 rounds
def test_deep_track_loss():
    run_faults("deep_track_loss")

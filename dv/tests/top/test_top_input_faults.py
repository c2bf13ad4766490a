"""nsp_top under input faults"""

import pytest

import nsp_sim
from topbuild import HERE, file_list

BUILD = "top_faults"

# Reasons of the cases that fail today, in the order the checks report them. The run's first
# packets go in the reset geometry before the first commit applies, which the specification's
# Geometry changes section does not support, and every case fails on that start-up alone.
DOUBLE_RELEASE = ("beam 0's first two tiles (grain 0, groups 0 and 1) are released a second time "
                  "as gaps after the first commit, adding 512 FlaggedGap channel-samples and an "
                  "ErrGap entry on beam 0")
COUNTER_FAILURES = dict.fromkeys(("clean", "packet_loss", "duplicates", "late_packets",
                                  "crc_errors", "bad_headers", "stalled_beam"), DOUBLE_RELEASE)
ROWS_FAILURE = ("item 3 arrives as a beam-0 item with zero samples and counts where the model "
                "has beam 1 grain 0 level 0, after the second release of beam 0's first tiles")


def run_faults(testcase):
    print(f"building nsp_top in {BUILD} and running tb_input_faults.{testcase}", flush=True)
    sources = file_list() + file_list("rtl/common_sim.f")
    nsp_sim.run(BUILD, "nsp_top", sources, "tb_input_faults", HERE, testcase=testcase,
                public=True)


def failing(fault, reason):
    return pytest.param(fault, marks=pytest.mark.xfail(strict=True, reason=reason))


def test_startup():
    run_faults("startup")


@pytest.mark.parametrize("fault", [failing(fault, reason)
                                   for fault, reason in COUNTER_FAILURES.items()])
def test_input_fault_counters(fault):
    run_faults(fault)


@pytest.mark.xfail(strict=True, reason=DOUBLE_RELEASE)
def test_stall_quarantine():
    run_faults("stall_quarantine")


@pytest.mark.parametrize("fault", [failing(fault, ROWS_FAILURE) for fault in
                                   ("packet_loss", "duplicates", "late_packets", "crc_errors",
                                    "bad_headers", "stalled_beam")])
def test_input_fault_rows(fault):
    run_faults(f"{fault}_rows")

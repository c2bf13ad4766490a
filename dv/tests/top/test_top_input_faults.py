"""nsp_top under input faults"""

import pytest

import nsp_sim
from topbuild import HERE, file_list

BUILD = "top_faults"

# Reasons of the cases that fail today, in the order the checks report them
DOUBLE_RELEASE = ("beam 0's first two tiles (grain 0, groups 0 and 1) are released a second time "
                  "as gaps after the first commit, adding 512 FlaggedGap channel-samples and two "
                  "ErrGap entries on beam 0")
COUNTER_FAILURES = {
    "clean": DOUBLE_RELEASE,
    "packet_loss": DOUBLE_RELEASE + ", and the two lost beam-1 tiles are counted nowhere "
    "(FlaggedGap 0, model 512) and not logged",
    "duplicates": DOUBLE_RELEASE + ", and the copy of a packet already released is not counted "
    "(Duplicate 1, model 2)",
    "late_packets": DOUBLE_RELEASE + ", and one late packet and its empty slot are counted "
    "nowhere (Late 1, model 2, FlaggedGap 256, model 512)",
    "crc_errors": DOUBLE_RELEASE + ", and the two rejected beam-1 tiles are counted nowhere "
    "(FlaggedReject 0, model 512)",
    "bad_headers": DOUBLE_RELEASE + ", and the empty and the rejected beam-1 tiles are counted "
    "nowhere (FlaggedGap 0, model 512, FlaggedReject 0, model 256)",
    "stalled_beam": DOUBLE_RELEASE + ", and the four missing beam-1 tiles are counted nowhere "
    "(FlaggedGap 0, model 1024) and not logged",
}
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


@pytest.mark.xfail(strict=True, reason=DOUBLE_RELEASE + ", the stalled beam's gap tiles are "
                   "counted nowhere, and the beam state machine is not built, so beam 1 stays in "
                   "PRIME with no ErrStall entry")
def test_stall_quarantine():
    run_faults("stall_quarantine")


@pytest.mark.parametrize("fault", [failing(fault, ROWS_FAILURE) for fault in
                                   ("packet_loss", "duplicates", "late_packets", "crc_errors",
                                    "bad_headers", "stalled_beam")])
def test_input_fault_rows(fault):
    run_faults(f"{fault}_rows")

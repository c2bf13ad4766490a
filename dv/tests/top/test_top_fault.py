"""nsp_top fault confinement"""

import pytest

import nsp_sim
from topbuild import HERE, file_list

FAR_GRAIN = ("the double-bit error in the far-history beat read for beam 1's grain-4 item is logged "
             "with grain 3, and the grain-4 item is the one that loses count (rows 16 to 19 at "
             "1,536 against 2,048), so the entry does not cover the item whose windows read the "
             "word, against the request tag of the External memory section")


def run_fault(module, testcase):
    print(f"building nsp_top and running {module}.{testcase}", flush=True)
    sources = file_list() + file_list("rtl/common_sim.f")
    nsp_sim.run("top_fault", "nsp_top", sources, module, HERE, testcase=testcase, public=True)


def test_quarantine_stall():
    run_fault("tb_fault_quarantine", "stall")


@pytest.mark.long
def test_quarantine_write_response():
    run_fault("tb_fault_quarantine", "write_response")


@pytest.mark.long
def test_quarantine_error_limit():
    run_fault("tb_fault_quarantine", "error_limit")


def test_quarantine_region():
    run_fault("tb_fault_quarantine", "region_violation")


def test_straddling_pulse():
    run_fault("tb_fault_quarantine", "straddling_pulse")


@pytest.mark.long
@pytest.mark.xfail(strict=True, reason=FAR_GRAIN)
def test_far_word_double_bit():
    run_fault("tb_fault_far", "far_word_double_bit")


def test_quarantine_mode_change():
    run_fault("tb_fault_drain", "mode_change_while_draining")


def test_scrub():
    run_fault("tb_fault_scrub", "scrub_repairs_and_reports")


def test_interrupts():
    run_fault("tb_fault_irq", "interrupt_sources")


def test_ring_write_retry():
    run_fault("tb_fault_ring", "ring_write_retry")


def test_reset_with_quarantine():
    run_fault("tb_fault_reset", "reset_with_quarantine")

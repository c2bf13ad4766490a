"""nsp_top fault confinement"""

import nsp_sim
from topbuild import HERE, file_list


def run_fault(module, testcase):
    print(f"building nsp_top and running {module}.{testcase}", flush=True)
    sources = file_list() + file_list("rtl/common_sim.f")
    nsp_sim.run("top_fault", "nsp_top", sources, module, HERE, testcase=testcase, public=True)


def test_quarantine_stall():
    run_fault("tb_fault_quarantine", "stall")


def test_quarantine_write_response():
    run_fault("tb_fault_quarantine", "write_response")


def test_quarantine_error_limit():
    run_fault("tb_fault_quarantine", "error_limit")


def test_straddling_pulse():
    run_fault("tb_fault_quarantine", "straddling_pulse")


def test_scrub():
    run_fault("tb_fault_scrub", "scrub_repairs_and_reports")


def test_interrupts():
    run_fault("tb_fault_irq", "interrupt_sources")


def test_reset_with_quarantine():
    run_fault("tb_fault_reset", "reset_with_quarantine")


def test_quarantine_region():
    run_fault("tb_fault_quarantine", "region_violation")


def test_mode_change_while_draining():
    run_fault("tb_fault_drain", "mode_change_while_draining")


def test_far_word_double_bit():
    run_fault("tb_fault_far", "far_word_double_bit")

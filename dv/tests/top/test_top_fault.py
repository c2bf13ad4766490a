"""nsp_top fault confinement"""

import pytest

import nsp_sim
from topbuild import HERE, file_list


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


def test_far_word_double_bit():
    run_fault("tb_fault_far", "far_word_double_bit")


def test_far_read_response():
    run_fault("tb_fault_far", "far_read_response")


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


def test_payload_word_double_bit():
    run_fault("tb_fault_payload", "payload_word_double_bit")


def test_lost_grain_counts():
    run_fault("tb_fault_lost", "lost_grain_counts")


def test_log_copy_word_errors():
    run_fault("tb_fault_log", "copy_word_errors")


def test_log_close_with_full_queue():
    run_fault("tb_fault_log", "close_with_full_queue")


def test_scrub_word_address_and_ram():
    run_fault("tb_fault_scrub_address", "scrub_word_address_and_ram")


def test_log_closing_bound():
    run_fault("tb_fault_log", "closing_bound")


def test_overflow_events_logged():
    run_fault("tb_cand_overflow", "overflow_events_logged")

"""nsp_top beam-state and scrub wiring"""

from topbuild import run_top


def test_quarantine_and_release():
    run_top("tb_fault_wiring")

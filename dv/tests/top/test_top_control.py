"""nsp_top register, reset and initialization tests"""

from topbuild import run_top


def test_reset_and_id():
    run_top("tb_reset_and_id")


def test_init_sequence():
    run_top("tb_init_sequence")


def test_first_cycle_access():
    run_top("tb_first_cycle")


def test_reset_mid_traffic():
    run_top("tb_reset_mid_traffic")


def test_commit_shadow():
    run_top("tb_commit_shadow")


def test_commit_frame():
    run_top("tb_commit_frame")

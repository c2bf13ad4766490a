"""nsp_top at confirmed sequence jumps and the sequence wrap"""

import pytest

import nsp_sim
from topbuild import HERE, file_list


def run_jumps(testcase):
    print(f"building nsp_top and running tb_sequence_jumps.{testcase}", flush=True)
    sources = file_list() + file_list("rtl/common_sim.f")
    nsp_sim.run("top_jumps", "nsp_top", sources, "tb_sequence_jumps", HERE, testcase=testcase,
                public=True)


def test_jump_reads_no_unwritten_history():
    run_jumps("jump_reads_no_unwritten_history")


def test_jump_head_item_empty():
    run_jumps("jump_head_item_empty")


def test_commit_in_jump_release():
    run_jumps("commit_in_jump_release")


def test_commit_in_jump_release_near():
    run_jumps("commit_in_jump_release_near")


def test_sequence_wrap():
    run_jumps("sequence_wrap")


def test_trigger_holdoff_across_wrap():
    run_jumps("trigger_holdoff_across_wrap")


def test_search_across_wrap():
    run_jumps("search_across_wrap")


def test_trigger_holdoff_lapse_after_jumps():
    run_jumps("trigger_holdoff_lapse_after_jumps")


def test_trigger_holdoff_across_short_jump():
    run_jumps("trigger_holdoff_across_short_jump")


@pytest.mark.xfail(strict=True, reason="the gap entries of the second and third jumps are logged one "
                   "event at a time, because the retired grain still lies in the first segment and "
                   "reads them as passed (README, known issues)")
def test_trigger_holdoff_lapse_after_wrap():
    run_jumps("trigger_holdoff_lapse_after_wrap")

"""nsp_top trigger latency"""

from topbuild import run_top


def test_top_latency():
    run_top("tb_latency")

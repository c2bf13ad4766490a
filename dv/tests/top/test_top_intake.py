"""nsp_top front-end intake at port peak"""

import nsp_sim
from topbuild import HERE, file_list


def run_case(module, testcase):
    print(f"building nsp_top and running {module}.{testcase}", flush=True)
    sources = file_list() + file_list("rtl/common_sim.f")
    nsp_sim.run("top_intake", "nsp_top", sources, module, HERE, testcase=testcase, public=True)


def test_span_at_port_peak():
    run_case("tb_intake", "span_at_port_peak")


def test_span_of_32_at_port_peak():
    run_case("tb_intake", "span_of_32_at_port_peak")


def test_many_beams_at_port_peak():
    run_case("tb_intake", "many_beams_at_port_peak")

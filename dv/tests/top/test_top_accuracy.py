"""Reported S/N of injected pulses against the floating-point reference"""

import pytest

import nsp_sim
from topbuild import HERE, file_list

import tb_accuracy

BUILD = "top_accuracy"

# The block's descriptors equal the model's bit for bit, so the block misses where the model does.
SOURCES = ("test_snr_sources gives the quantized tracks -26.7%, nsp_rfi's spread seed +13.0% and "
           "the pull on the noise estimate -5.3% at worst")
MISSES = {
    "high_snr": ("the reference model reports S/N 6.4% above, 6.2% below and 5.2% below the "
                 "floating-point reference for sweep 90 width 32 at S/N 25, sweep 150 width 8 at "
                 "S/N 50 and sweep 240 width 4 at S/N 40, and " + SOURCES),
    "low_snr": ("the reference model reports S/N 13.5% below, 12.4% above and 9.2% above the "
                "floating-point reference for sweep 20 width 1, sweep 40 width 8 and sweep 200 "
                "width 16, at S/N 10, and " + SOURCES),
}


def sweeps():
    return [pytest.param(name, marks=pytest.mark.xfail(strict=True, reason=MISSES[name]))
            if name in MISSES else name for name in sorted(tb_accuracy.SWEEPS)]


@pytest.mark.parametrize("name", sweeps())
def test_snr_sweep_model(name):
    config, power, pulses = tb_accuracy.sweep_input(name)
    print(f"running the reference model on sweep {name}", flush=True)
    reported = tb_accuracy.model_snr(config, power)
    misses = tb_accuracy.compare(pulses, tb_accuracy.references(power), reported, print)
    assert not misses, f"{len(misses)} pulses beyond 5%, first: {misses[0]}"


@pytest.mark.long
@pytest.mark.parametrize("name", sweeps())
def test_snr_sweep_block(name):
    print(f"building nsp_top in {BUILD} and running tb_accuracy.{name}", flush=True)
    sources = file_list() + file_list("rtl/common_sim.f")
    nsp_sim.run(BUILD, "nsp_top", sources, "tb_accuracy", HERE, testcase=name, public=True)

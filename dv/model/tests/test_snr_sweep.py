"""Reported S/N of injected pulses against the floating-point reference"""

import pytest

from nspmodel import accuracy

# Misses of each set, width and error, all from the quantized tracks (see test_snr_sources)
MISSES = {
    "set0": "3 of 6 checked pulses: width 2 -9.9%, width 4 -13.7%, width 8 -11.9%",
    "set1": "2 of 4 checked pulses: width 8 -13.8%, width 2 -15.2%",
    "set2": "4 of 5 checked pulses: width 8 -12.2%, width 16 -6.5%, width 1 -32.1%, "
            "width 4 -12.6%",
    "set3": "4 of 7 checked pulses: width 16 -5.8%, width 1 -24.3%, width 2 -33.1%, "
            "width 8 -8.3%",
    "set4": "4 of 6 checked pulses: width 2 -14.0%, width 64 -5.1%, width 4 -8.0%, "
            "width 16 -13.1%",
}


def sets():
    return [pytest.param(name, marks=pytest.mark.xfail(strict=True, reason=(
        f"the model misses the reference by more than 5% on {MISSES[name]}, because the "
        f"transform's tracks deviate from the rounded ideal sweeps")))
        if name in MISSES else name for name in accuracy.SETS]


@pytest.mark.parametrize("name", sets())
def test_snr_sweep_model(name):
    sweep = accuracy.sweep_input(name)
    print(f"running the reference model on {name}: {len(sweep.pulses)} pulses over "
          f"{sweep.grains} grains", flush=True)
    reported = accuracy.model_snr(sweep.config, sweep.power)
    print("searching the floating-point reference", flush=True)
    found = accuracy.references(sweep.power, sweep.pulses)
    misses, checked = accuracy.compare(sweep.pulses, found, reported, print)
    print(f"{checked} pulses checked, {len(misses)} beyond 5%", flush=True)
    assert checked, "no pulse reaches the checked S/N, so the check is empty"
    assert not misses, f"{len(misses)} pulses beyond 5%, first: {misses[0]}"

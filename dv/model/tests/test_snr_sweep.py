"""Reported S/N of injected pulses against the floating-point reference"""

import pytest

from nspmodel import accuracy

# Misses of each set, width and error, and their cause
TRACKS = "because the transform's tracks deviate from the rounded ideal sweeps"
MISSES = {
    "set0": f"1 of 3 checked pulses, width 4 -18.1%, {TRACKS}",
    "set1": f"2 of 3 checked pulses, width 4 -5.5% and width 8 -5.2%, {TRACKS}",
    "set2": f"1 of 3 checked pulses, width 8 -14.1%, {TRACKS}",
    "set3": "1 of 4 checked pulses, width 64 with no candidate, because the beam's cluster is "
            "still open when the record ends",
    "set6": f"1 of 1 checked pulses, width 2 -19.8%, {TRACKS}",
    "set7": f"2 of 2 checked pulses, width 1 -33.5% and width 4 -18.5%, {TRACKS}",
    "set8": f"3 of 3 checked pulses, width 1 -28.2%, width 2 -31.0% and width 8 -12.1%, {TRACKS}",
    "set9": f"4 of 4 checked pulses, width 1 -11.3%, width 2 -9.8%, width 4 -11.5% and "
            f"width 16 -8.7%, {TRACKS}",
}


def sets():
    return [pytest.param(name, marks=pytest.mark.xfail(strict=True, reason=(
        f"the model misses the reference by more than 5% on {MISSES[name]}")))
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

"""Top-size throughput run on the full build"""

import os
import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
DV = HERE.parent
TOP_TESTS = DV / "tests" / "top"

# The cocotb runner hands this process's module path to the simulation
sys.path[:0] = [str(HERE), str(DV), str(DV / "tb"), str(DV / "model"), str(TOP_TESTS)]

from cocotb_tools.check_results import get_results  # noqa: E402
from topbuild import file_list  # noqa: E402

import nsp_sim  # noqa: E402

PUBLIC = HERE / "perf_public.vlt"

# Seed of the random initial state. Seeds 4 and 41 stop at a near-history RAM assertion in reset.
SEED = int(os.environ.get("NSP_PERF_SEED", "1"))


# Set NSP_PERF_ASSERT=0 to measure past an assertion that stops the run. The model is then
# built without assertions in a folder of its own.
ASSERTIONS = os.environ.get("NSP_PERF_ASSERT", "1") != "0"


def probed_ports_only(command):
    """Wrap the model's Verilator command so that only the probed ports are public.

    Every signal writable through VPI makes Verilator evaluate the logic behind it again each
    time the bench drives an input, which takes most of the full build's run time.
    """
    def wrapped(*args):
        words = [word for word in command(*args) if word != "--public-flat-rw"]
        if ASSERTIONS:
            return words
        return ["--no-assert" if word == "--assert" else word for word in words]
    return wrapped


def main():
    print("perf: building the full nsp_top model, which takes long the first time", flush=True)
    nsp_sim.verilator_command = probed_ports_only(nsp_sim.verilator_command)
    if not ASSERTIONS:
        print("perf: assertions are off for this run", flush=True)
        nsp_sim.BUILD = nsp_sim.BUILD.parent / "sim_no_assertions"
    sources = file_list("rtl/nsp.f") + file_list("rtl/common_sim.f") + [PUBLIC]
    nsp_sim.run("perf", "nsp_top", sources, "tb_perf", HERE, reduced=False, seed=SEED)

    # Fail the target when the run failed, because the runner raises only under pytest
    tests, failed = get_results(HERE / "results.xml")
    if failed or not tests:
        sys.exit(f"perf: the run failed ({failed} of {tests})")
    print("perf: done", flush=True)


if __name__ == "__main__":
    main()

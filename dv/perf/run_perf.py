"""Performance cases on the full build"""

import os
import pathlib
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent
DV = HERE.parent
TOP_TESTS = DV / "tests" / "top"

# The cocotb runner hands this process's module path to the simulation
sys.path[:0] = [str(HERE), str(DV), str(DV / "tb"), str(DV / "model"), str(TOP_TESTS)]

from cocotb_tools.check_results import get_results  # noqa: E402
from topbuild import file_list  # noqa: E402

import nsp_sim  # noqa: E402

# Cases of the bench, run one after another on one model
CASES = ("many_beams", "rate_scaled", "rate", "hit_storm", "latency_top", "latency_levels")

# Seed of the random initial state
SEED = int(os.environ.get("NSP_PERF_SEED", "1"))

# Set NSP_PERF_ASSERT=0 to measure past an assertion that stops the run. The model is then
# built without assertions in a folder of its own.
ASSERTIONS = os.environ.get("NSP_PERF_ASSERT", "1") != "0"

# Set NSP_PERF_THREADS to build the model with that many Verilator threads, in a folder of
# its own
THREADS = int(os.environ.get("NSP_PERF_THREADS", "1"))


def without_assertions(command):
    """Wrap the model's Verilator command so that it builds without assertions."""
    def wrapped(*args):
        return ["--no-assert" if word == "--assert" else word for word in command(*args)]
    return wrapped


def with_threads(command, threads):
    """Wrap the model's Verilator command so that it builds with the given threads."""
    def wrapped(*args):
        return command(*args) + ["--threads", str(threads)]
    return wrapped


def main():
    cases = os.environ.get("NSP_PERF_CASES", ",".join(CASES)).split(",")
    unknown = sorted(set(cases) - set(CASES))
    if unknown:
        sys.exit(f"perf: unknown cases {unknown}, the cases are {', '.join(CASES)}")

    # Make only the ports and the observation point public. Every public signal slows the
    # full build's evaluation, and the RAM arrays that the fault benches write are huge here.
    nsp_sim.VISIBILITY["nsp_top"] = ("dv/perf/perf_public.vlt", ["-fno-expand"])

    # Give every variant of the model a folder of its own, because the folder's name does not
    # see the wrapped command
    folder = "sim"
    if not ASSERTIONS:
        print("perf: assertions are off for this run", flush=True)
        nsp_sim.verilator_command = without_assertions(nsp_sim.verilator_command)
        folder += "_no_assertions"
    if THREADS > 1:
        print(f"perf: the model runs on {THREADS} threads", flush=True)
        nsp_sim.verilator_command = with_threads(nsp_sim.verilator_command, THREADS)
        folder += f"_threads_{THREADS}"
    nsp_sim.BUILD = nsp_sim.BUILD.parent / folder
    sources = file_list("rtl/nsp.f") + file_list("rtl/common_sim.f")

    # Build the model, which takes long the first time
    print("perf: building the full nsp_top model", flush=True)
    started = time.monotonic()
    nsp_sim.build("nsp_top", sources, reduced=False)
    print(f"perf: model ready after {time.monotonic() - started:.0f} s", flush=True)

    # Run each case and collect the failures
    failures = []
    for case in cases:
        print(f"perf: running the {case} case", flush=True)
        started = time.monotonic()
        results = HERE / f"{case}.result.xml"
        nsp_sim.run("perf", "nsp_top", sources, "tb_perf", HERE, reduced=False, seed=SEED,
                    testcase=f"perf_{case}", results_xml=str(results))

        # Fail the target when the run failed, because the runner raises only under pytest
        tests, failed = get_results(results)
        minutes = (time.monotonic() - started) / 60
        outcome = "failed" if failed or not tests else "passed"
        print(f"perf: the {case} case {outcome} after {minutes:.1f} minutes", flush=True)
        if outcome == "failed":
            failures.append(case)
    if failures:
        sys.exit(f"perf: failed cases: {', '.join(failures)}")
    print("perf: every case passed", flush=True)


if __name__ == "__main__":
    main()

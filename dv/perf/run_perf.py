"""Top-size throughput run on the full build"""

import os
import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
DV = HERE.parent
TOP_TESTS = DV / "tests" / "top"

# The cocotb runner hands this process's module path to the simulation
sys.path[:0] = [str(HERE), str(DV), str(DV / "tb"), str(DV / "model"), str(TOP_TESTS)]

from topbuild import file_list  # noqa: E402

import nsp_sim  # noqa: E402

# Seed of the random initial state. Seeds 4 and 41 stop at a near-history RAM assertion in reset.
SEED = int(os.environ.get("NSP_PERF_SEED", "1"))


def main():
    print("perf: building the full nsp_top model, which takes long the first time", flush=True)
    sources = file_list("rtl/nsp.f") + file_list("rtl/common_sim.f")
    nsp_sim.run("perf", "nsp_top", sources, "tb_perf", HERE, reduced=False, seed=SEED)
    print("perf: done", flush=True)


if __name__ == "__main__":
    main()

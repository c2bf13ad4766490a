"""Build helpers for the nsp_top tests"""

import os
import pathlib
import sys

HERE = pathlib.Path(__file__).resolve().parent
DV = HERE.parents[1]
ROOT = DV.parent
sys.path[:0] = [str(DV), str(DV / "tb")]
os.environ["PYTHONPATH"] = os.pathsep.join([str(DV / "tb"), str(DV / "model"),
                                            os.environ.get("PYTHONPATH", "")])

import nsp_sim  # noqa: E402

PACKAGE_FILES = {"rtl/pkg/nsp_pkg.sv", "rtl/pkg/nsp_reg_pkg.sv"}


def file_list(name="rtl/nsp_reduced.f"):
    """Return the source files of a .f list and the lists it includes, packages left out."""
    sources = []
    for line in (ROOT / name).read_text().splitlines():
        words = line.split("//")[0].split()
        if not words or words[0].startswith("+"):
            continue
        if words[0] == "-f":
            sources += file_list(words[1])
        elif words[0].endswith((".sv", ".v")) and words[0] not in PACKAGE_FILES:
            sources.append(ROOT / words[0])
    return sources


def run_top(test_module, testcase=None, seed=1):
    """Run a cocotb module against the reduced nsp_top with internal signals visible."""
    print(f"building nsp_top and running {test_module}", flush=True)
    sources = file_list() + file_list("rtl/common_sim.f")
    nsp_sim.run("top_env", "nsp_top", sources, test_module, HERE, seed=seed,
                testcase=testcase, public=True)


def run_loopback(test_module, testcase=None, seed=1):
    """Run a component self-test on the loopback harness, with no design."""
    print(f"building the loopback harness and running {test_module}", flush=True)
    nsp_sim.run("top_env_loopback", "nsp_tb_loopback", [HERE / "nsp_tb_loopback.sv"],
                test_module, HERE, seed=seed, testcase=testcase)

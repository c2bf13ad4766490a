"""Build and run one cocotb bench on Verilator."""

import os
import pathlib

from cocotb_tools.runner import get_runner

ROOT = pathlib.Path(__file__).resolve().parents[1]
BUILD = ROOT / "build" / "sim"
PACKAGES = [ROOT / "rtl" / "pkg" / "nsp_pkg.sv", ROOT / "rtl" / "pkg" / "nsp_reg_pkg.sv"]
INCLUDES = [ROOT / "rtl" / "common"]


def rtl(*paths):
    """Return absolute paths of RTL files given relative to rtl/."""
    return [ROOT / "rtl" / path for path in paths]


def file_list(name):
    """Return the source files of a .f list, following nested lists, paths from the root."""
    sources = []
    for line in (ROOT / name).read_text().splitlines():
        words = line.split()
        if not words or words[0].startswith(("+", "//")):
            continue
        if words[0] == "-f":
            sources += file_list(words[1])
        else:
            sources.append(ROOT / words[0])
    return sources


def run(name, toplevel, sources, test_module, test_dir, parameters=None,
        reduced=True, seed=1, testcase=None, public=False):
    """Build `toplevel` from the packages and `sources`, then run `test_module` on it.

    Every run starts from random initial register and RAM state with assertions on.
    A failing cocotb test makes the runner raise, which fails the calling pytest case.
    """
    build_dir = BUILD / name
    defines = {"NSP_REDUCED": 1} if reduced else {}
    build_args = [
        "--assert",
        "--x-assign", "unique",
        "--x-initial", "unique",
        "-Wno-fatal",
        "-Wno-lint",
        "-Wno-style",
        "-O2",
    ]
    if public:
        build_args.append("--public-flat-rw")
    runner = get_runner("verilator")
    runner.build(
        sources=[str(path) for path in PACKAGES + list(sources)],
        hdl_toplevel=toplevel,
        build_dir=str(build_dir),
        parameters=parameters or {},
        defines=defines,
        includes=[str(path) for path in INCLUDES],
        build_args=build_args,
        always=False,
    )
    runner.test(
        hdl_toplevel=toplevel,
        test_module=test_module,
        test_dir=str(test_dir),
        build_dir=str(build_dir),
        seed=seed,
        testcase=testcase,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        extra_env={"PYTHONPATH": os.pathsep.join([str(ROOT / "dv"), str(test_dir),
                                                  os.environ.get("PYTHONPATH", "")])},
    )

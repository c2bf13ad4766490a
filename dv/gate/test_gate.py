"""Gate-level checks of a synthesized unit"""

import importlib.util
import os
import pathlib
import re
import xml.etree.ElementTree as ElementTree

from cocotb_tools.runner import get_runner

from nsp_sim import ROOT

HERE = pathlib.Path(__file__).resolve().parent
UNIT = "nsp_cand"
UNIT_TESTS = ROOT / "dv" / "tests" / "unit" / "cand"


def unit_cases():
    """Return the case list of the unit test, so that every unit case runs on the netlist."""
    spec = importlib.util.spec_from_file_location("cand_unit_test", UNIT_TESTS / "test_cand.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module.TESTS


UNIT_CASES = unit_cases()
CONTROLS = ["init_done_o", "cand_ready_o", "trigger_ready_o", "mem_req_valid_o",
            "mem_write_valid_o", "trig_valid_o", "ring_write_index_o", "ring_fault_o",
            "cand_overflow_o", "error_valid_o", "error_lost_o"]
NETLIST = pathlib.Path(os.environ.get(
    "NSP_GATE_NETLIST",
    ROOT / "build" / "pnr" / "reduced" / UNIT / "results" / "asap7" / f"{UNIT}_reduced" / "base"
    / "1_2_yosys.v"))
BUILD = ROOT / "build" / "gate" / UNIT


def cell_models():
    """Return the platform's RVT cell models and its empty physical cells, read in place."""
    flow = os.environ.get("FLOW_HOME")
    assert flow, "FLOW_HOME is not set, so the cell models cannot be found"
    folder = pathlib.Path(flow) / "platforms" / "asap7" / "verilog" / "stdcell"
    models = sorted(folder.glob("*RVT*.v")) + [folder / "empty.v"]
    assert all(path.is_file() for path in models) and len(models) > 1, f"no cell models in {folder}"
    return models


def netlist_inputs():
    """Return the data and control inputs of the unit's module in the netlist."""
    text = NETLIST.read_text()
    start = re.search(rf"^module {UNIT}\s*\(", text, re.MULTILINE)
    assert start, f"module {UNIT} not found in {NETLIST}"
    body = text[start.end():text.index("endmodule", start.end())]
    names = re.findall(r"^\s*input\s+(?:\[[^\]]+\]\s*)?(\w+)\s*;", body, re.MULTILINE)
    assert "clk_i" in names and "rst_ni" in names, "clock or reset input not found"
    return [name for name in names if name not in ("clk_i", "rst_ni")]


def build():
    """Compile the netlist with the cell and macro models in Icarus."""
    assert NETLIST.is_file(), f"netlist {NETLIST} missing, run make pnr-check"
    sources = [NETLIST] + cell_models() + sorted((ROOT / "rtl" / "common" / "fakeram").glob("*.sv"))
    runner = get_runner("icarus")
    print(f"gate: compiling {NETLIST.name} of {UNIT} in {BUILD}", flush=True)
    runner.build(sources=sources, hdl_toplevel=UNIT, build_dir=BUILD, timescale=("1ps", "1ps"),
                 build_args=["-g2012"], always=True)
    return runner


def run_cases(runner, results, **options):
    """Run cocotb cases on the compiled netlist, never reading the results of an earlier run."""
    results.unlink(missing_ok=True)
    runner.test(hdl_toplevel=UNIT, hdl_toplevel_lang="verilog", build_dir=BUILD,
                results_xml=results, **options)


def check_results(results, expected):
    """Fail unless every expected case ran and passed."""
    outcomes = {}
    for case in ElementTree.parse(results).iter("testcase"):
        outcomes[case.get("name")] = [child.tag for child in case] or ["passed"]
    for name in expected:
        print(f"gate: {name} {' '.join(outcomes.get(name, ['not run']))}", flush=True)
    passed = [name for name in expected if outcomes.get(name) == ["passed"]]
    assert passed == expected, f"{len(passed)} of {len(expected)} cases passed"


def python_path(*folders):
    return os.pathsep.join([str(folder) for folder in folders] + [os.environ.get("PYTHONPATH", "")])


def test_reset_from_unknown():
    runner = build()
    inputs = netlist_inputs()
    print(f"gate: reset check with {len(inputs)} inputs held at 0", flush=True)
    run_cases(runner, BUILD / "reset.xml", test_module="gate_reset", test_dir=HERE,
              extra_env={"NSP_GATE_INPUTS": ",".join(inputs),
                         "NSP_GATE_CONTROLS": ",".join(CONTROLS),
                         "PYTHONPATH": python_path(HERE, ROOT / "dv", ROOT / "dv" / "tb")})
    check_results(BUILD / "reset.xml", ["reset_from_unknown"])


def test_unit_cases():
    runner = build()
    print(f"gate: unit cases {' '.join(UNIT_CASES)}", flush=True)
    run_cases(runner, BUILD / "unit.xml", test_module="cand_tests", testcase=UNIT_CASES,
              test_dir=UNIT_TESTS, seed=1,
              extra_env={"PYTHONPATH": python_path(UNIT_TESTS, ROOT / "dv", ROOT / "dv" / "tb",
                                                   ROOT / "dv" / "model")})
    check_results(BUILD / "unit.xml", UNIT_CASES)

"""Build and run one cocotb bench on Verilator."""

import fcntl
import fnmatch
import hashlib
import json
import os
import pathlib
import shutil
import subprocess
import time

import cocotb_tools.config
from cocotb_tools.runner import get_runner

ROOT = pathlib.Path(__file__).resolve().parents[1]
BUILD = pathlib.Path(os.environ.get("NSP_SIM_MODELS", ROOT / "build" / "sim"))
SHARED = [pathlib.Path(path) for path in os.environ.get("NSP_SIM_SHARED", "").split(os.pathsep)
          if path]
PACKAGES = [ROOT / "rtl" / "pkg" / "nsp_pkg.sv", ROOT / "rtl" / "pkg" / "nsp_reg_pkg.sv"]
INCLUDES = [ROOT / "rtl" / "common", ROOT / "dv" / "formal"]

# Checkers of the formal proofs, bound into every unit build that holds their module, so that the
# unit tests run each property's concurrent twin. The top level runs without them.
CHECKERS = {
    "rtl/common/nsp_fifo_sync.sv": "dv/formal/nsp_fifo_sync_check.sv",
    "rtl/common/nsp_skid_buffer.sv": "dv/formal/nsp_skid_buffer_check.sv",
    "rtl/ctrl/nsp_ctrl_beam.sv": "dv/formal/nsp_ctrl_beam_check.sv",
    "rtl/cand/nsp_cand_ring.sv": "dv/formal/nsp_cand_ring_check.sv",
    "rtl/mem/nsp_mem_read_issue.sv": "dv/formal/nsp_mem_read_issue_check.sv",
    "rtl/mem/nsp_mem_reorder.sv": "dv/formal/nsp_mem_reorder_check.sv",
    "rtl/ingest/nsp_ingest_window.sv": "dv/formal/nsp_ingest_window_check.sv",
    "rtl/ctrl/nsp_ctrl_log_store.sv": "dv/formal/nsp_ctrl_log_store_check.sv",
}

# Signals that the benches of a top level reach, in a control file, and the options its build
# needs. A top level without an entry gets every signal readable and writable, which is simple
# but slow for a large model. Verilator's expansion of wide expressions took over 11 GB on
# nsp_top once most signals were read-only, so that build turns it off.
VISIBILITY = {"nsp_top": ("dv/nsp_top_public.vlt", ["-fno-expand"]),
              "nsp_mem": ("dv/nsp_mem_public.vlt", [])}
BLOCK_TOP = "nsp_top"

VERILATOR_ARGS = [
    "--assert",
    "--x-assign", "unique",
    "--x-initial", "unique",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "-O2",
    "--coverage-line",
    "--coverage-user",
]

# Compile the evaluation code at -O1 and the one-time set-up code without optimization. Against
# the default -Os this more than halves the C++ compile of nsp_top, for a simulation about a sixth
# slower.
MAKE_ARGS = ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1", "VM_TRACE=0"]
STAMP = "model.json"

# Line, branch and cover-property counts of every run, which make coverage merges
COVERAGE = pathlib.Path(os.environ.get("NSP_COVERAGE_DIR", ROOT / "build" / "coverage"))

# Set to 1 to end each cocotb regression at its first failing test, as the mutant runner does
FIRST_FAILURE = "NSP_FIRST_FAILURE"

# Test results of the last run on each tree, which the mutant runner takes as its baseline
RESULTS = ROOT / "build" / "test" / "results.json"
TREE_PARTS = ["rtl", "dv", "doc", "sw", "pytest.ini"]
GENERATED = ["__pycache__", "*.pyc", ".pytest_cache", "results.xml", "sim_build", "*.result.xml"]


def tree_digest(root=ROOT):
    """Return one digest over every file that a test run reads, so that results name their tree.

    Files that the runs themselves leave in the tree, the ignored files of .gitignore, are
    left out.
    """
    digest = hashlib.sha256()
    for part in TREE_PARTS:
        top = root / part
        files = [top] if top.is_file() else sorted(top.rglob("*"))
        for path in files:
            generated = any(fnmatch.fnmatch(name, pattern)
                            for name in path.relative_to(root).parts for pattern in GENERATED)
            if path.is_file() and not generated:
                digest.update(str(path.relative_to(root)).encode() + b"\0")
                digest.update(path.read_bytes())
    return digest.hexdigest()


def read_results(tree):
    """Return the recorded cases of a tree, or of any tree for None, with outcome and seconds."""
    try:
        recorded = json.loads(RESULTS.read_text())
    except (OSError, ValueError):
        return {}
    return recorded["cases"] if tree is None or recorded.get("tree") == tree else {}


def write_results(tree, cases):
    """Add the cases of one run to the results of its tree, replacing those of another tree.

    A lock and an atomic rename keep two test runs that end together from losing cases.
    """
    RESULTS.parent.mkdir(parents=True, exist_ok=True)
    with open(RESULTS.with_suffix(".lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        merged = dict(read_results(tree))
        merged.update(cases)
        temporary = RESULTS.with_suffix(f".{os.getpid()}.tmp")
        temporary.write_text(json.dumps({"tree": tree, "cases": merged}, indent=1, sort_keys=True)
                             + "\n")
        temporary.replace(RESULTS)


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


def relative(path):
    """Return a path relative to the root where it lies below it, else the absolute path."""
    path = pathlib.Path(path).resolve()
    try:
        return str(path.relative_to(ROOT))
    except ValueError:
        return str(path)


def digest_files(paths):
    """Return one digest over the names and contents of files given relative to the root."""
    digest = hashlib.sha256()
    for path in paths:
        digest.update(path.encode() + b"\0")
        digest.update((ROOT / path).read_bytes())
    return digest.hexdigest()


def headers():
    """Return the include files that the sources may read, relative to the root."""
    found = []
    for folder in INCLUDES:
        found += sorted(relative(path) for path in folder.iterdir()
                        if path.suffix in (".svh", ".vh"))
    return found


def verilator_command(model_dir, toplevel, sources, parameters, defines):
    """Return the Verilator command that cocotb's runner would give, with sources relative.

    The sources are named relative to the root so that the generated C++ is the same in every
    copy of the tree, which lets ccache reuse objects between the product and mutant copies.
    A top level in VISIBILITY gets its control file and options instead of --public-flat-rw.
    """
    libs = cocotb_tools.config.libs_dir
    main = cocotb_tools.config.share_dir / "lib" / "verilator" / "verilator.cpp"
    command = [
        "verilator", "-cc", "--exe",
        "-Mdir", str(model_dir),
        "--top-module", toplevel,
        "--vpi",
        "--prefix", "Vtop",
        "-o", toplevel,
        "-LDFLAGS", f"-Wl,-rpath,{libs} -L{libs} -lcocotbvpi_verilator",
    ]
    command += VERILATOR_ARGS
    command += [f"-D{name}={value}" for name, value in sorted(defines.items())]
    command += [f"-I{relative(path)}" for path in INCLUDES]
    command += [f"-G{name}={value}" for name, value in sorted(parameters.items())]
    control, options = VISIBILITY.get(toplevel, (None, ["--public-flat-rw"]))
    command += options + ([control] if control else [])
    command += [str(main)] + sources
    return command


def make_command(model_dir):
    """Return the make command that compiles a Verilated model, through ccache where present."""
    jobs = os.environ.get("NSP_SIM_BUILD_JOBS", str(os.cpu_count() or 1))
    command = ["make", "-j", jobs, "-C", str(model_dir), "-f", "Vtop.mk"] + MAKE_ARGS
    if shutil.which("ccache"):
        command.append("OBJCACHE=ccache")
    return command


def build_environment():
    """Return the environment for a build, with the object cache inside the tree.

    CI starts with an empty home folder, so the cache lives under build/ unless the caller
    names another. Verilator's precompiled headers need the sloppiness below to be cached.
    """
    environment = dict(os.environ)
    environment.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    environment.setdefault("CCACHE_SLOPPINESS", "pch_defines,time_macros,include_file_mtime,"
                                                "include_file_ctime")
    return environment


def up_to_date(model_dir, toplevel, key):
    """Return True when a folder holds a finished model whose inputs are unchanged."""
    stamp = model_dir / STAMP
    if not stamp.is_file() or not (model_dir / toplevel).is_file():
        return False
    recorded = json.loads(stamp.read_text())
    try:
        return recorded["key"] == key and recorded["inputs"] == digest_files(recorded["files"])
    except OSError:
        return False


def read_inputs(model_dir):
    """Return the source files that Verilator read for a model, relative to the root."""
    text = (model_dir / "Vtop__ver.d").read_text().replace("\\\n", " ")
    files = []
    for word in text.split(":", 1)[1].split():
        path = pathlib.Path(word) if pathlib.Path(word).is_absolute() else ROOT / word
        if path.suffix in (".sv", ".svh", ".v", ".vh", ".vlt"):
            files.append(relative(path))
    return sorted(set(files))


def build(toplevel, sources, parameters=None, reduced=True):
    """Build the model of one configuration once and return its folder.

    The folder is named by a digest of the configuration and of every source and include file,
    so every test that asks for the same model shares one build, in this tree or in a shared
    model folder. A file lock makes concurrent requests from pytest-xdist workers wait for the
    first one instead of building the same model twice.
    """
    parameters = {name: str(value) for name, value in (parameters or {}).items()}
    defines = {"NSP_REDUCED": "1"} if reduced else {}
    names = list(dict.fromkeys(relative(path) for path in PACKAGES + list(sources)))
    if toplevel != BLOCK_TOP:
        names += [CHECKERS[name] for name in names if name in CHECKERS]
    config = {"toplevel": toplevel, "sources": names, "headers": headers(),
              "parameters": parameters, "defines": defines,
              "verilator": VERILATOR_ARGS, "make": MAKE_ARGS}
    control = []
    if toplevel in VISIBILITY:
        config["visibility"] = VISIBILITY[toplevel]
        control = [VISIBILITY[toplevel][0]]
    key = hashlib.sha256(json.dumps(config, sort_keys=True).encode())
    key.update(digest_files(names + config["headers"] + control).encode())
    key = key.hexdigest()
    folder_name = f"{toplevel}_{key[:16]}"

    # Reuse a model from a shared folder
    for shared in SHARED:
        if up_to_date(shared / folder_name, toplevel, key):
            return shared / folder_name

    model_dir = BUILD / folder_name
    BUILD.mkdir(parents=True, exist_ok=True)
    with open(BUILD / f"{folder_name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if up_to_date(model_dir, toplevel, key):
            return model_dir

        # Build from scratch, so that a half-built folder is never taken for a model
        print(f"building {toplevel} in {model_dir.relative_to(BUILD.parent)}", flush=True)
        started = time.monotonic()
        shutil.rmtree(model_dir, ignore_errors=True)
        model_dir.mkdir(parents=True)
        (model_dir / "config.json").write_text(json.dumps(config, indent=1) + "\n")
        for command in (verilator_command(model_dir, toplevel, names, parameters, defines),
                        make_command(model_dir)):
            if subprocess.run(command, cwd=ROOT, env=build_environment(),
                              stdout=subprocess.DEVNULL).returncode:
                raise RuntimeError(f"model build failed: {' '.join(command[:2])} for {toplevel}")
        files = read_inputs(model_dir)
        stamp = {"key": key, "files": files, "inputs": digest_files(files)}
        (model_dir / STAMP).write_text(json.dumps(stamp, indent=1) + "\n")
        print(f"built {toplevel} in {time.monotonic() - started:.0f} s", flush=True)
    return model_dir


def run(name, toplevel, sources, test_module, test_dir, parameters=None,
        reduced=True, seed=1, testcase=None, public=False, results_xml=None):
    """Build `toplevel` from the packages and `sources`, then run `test_module` on it.

    Every run starts from random initial register and RAM state with assertions on.
    A failing cocotb test makes the runner raise, which fails the calling pytest case. With
    NSP_FIRST_FAILURE set to 1 the tests after the first failing one do not run.
    The signals that a model shows depend on its top level alone (VISIBILITY), so `name` and
    `public` no longer select a build and are kept for the existing callers. An absolute
    `results_xml` keeps the results of runs that share a test folder apart.
    """
    model_dir = build(toplevel, sources, parameters, reduced)
    modules = [test_module]
    if os.environ.get(FIRST_FAILURE) == "1":
        modules.insert(0, "nsp_first_failure")
    COVERAGE.mkdir(parents=True, exist_ok=True)
    coverage_file = COVERAGE / f"{toplevel}_{os.getpid()}_{time.time_ns()}.dat"
    runner = get_runner("verilator")
    runner.test(
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        test_module=modules,
        test_dir=str(test_dir),
        build_dir=str(model_dir),
        seed=seed,
        testcase=testcase,
        results_xml=results_xml,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}",
                  f"+verilator+coverage+file+{coverage_file}"],
        extra_env={"PYTHONPATH": os.pathsep.join([str(ROOT / "dv"), str(test_dir),
                                                  os.environ.get("PYTHONPATH", "")])},
    )

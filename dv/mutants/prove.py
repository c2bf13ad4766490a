"""Mutant equivalence proofs"""

import concurrent.futures
import os
import pathlib
import re
import signal
import subprocess
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
BUILDS = {"full": "rtl/nsp.f", "reduced": "rtl/nsp_reduced.f"}
INCLUDE = ROOT / "rtl" / "common"
MACROS = "rtl/common_sim.f"
PROOF_SECONDS = 1800

# Both copies read undefined values as zero. Merging the logic that the copies share leaves the
# solver little more than the mutated cone. The registers keep no initial value, so the proof
# starts from every register state, and the assumptions added to the miter make the two copies
# start equal.
#
# The RAM macros are cut out. Their inputs become outputs of each copy, which the miter compares,
# and their outputs become inputs that the two copies share. Equal macro inputs give equal
# macro contents from an equal start, so the cut is sound, and it spares the solver the arrays.
MITER_SCRIPT = """\
{gold}
hierarchy -top {top}
proc
flatten
expose -evert t:fakeram* t:fakeregfile*
setundef -zero
rename {top} gold
design -stash gold
{gate}
hierarchy -top {top}
proc
flatten
expose -evert t:fakeram* t:fakeregfile*
setundef -zero
rename {top} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
memory_map
opt
write_rtlil {output}
"""

SBY_CONFIG = """\
[options]
mode prove

[engines]
abc pdr

[script]
read_rtlil {miter}
hierarchy -top miter
"""

REGISTER = re.compile(r"\$(a|s|)(dff|dffe|adff|adffe|sdff|sdffe|sdffce|aldff|aldffe|dffsr"
                      r"|dffsre)$")


def file_list(name):
    """Return the sources and defines of a .f list and the lists it includes."""
    files = []
    defines = []
    for line in (ROOT / name).read_text().splitlines():
        words = line.split("//")[0].split()
        if not words:
            continue
        if words[0].startswith("+define+"):
            defines += words[0].split("+")[2:]
        elif words[0] == "-f":
            nested_files, nested_defines = file_list(words[1])
            files += nested_files
            defines += nested_defines
        elif not words[0].startswith("+"):
            files.append(ROOT / words[0])
    return files, defines


def read_command(files, defines, top):
    """Return the Yosys commands that read one copy of the design below `top`.

    The macro models are read first as library cells, so that the design keeps them as
    instances.
    """
    macros, _ = file_list(MACROS)
    words = ["read_slang", "-DSYNTHESIS"] + [f"-D{define}" for define in defines]
    words += ["-I", str(INCLUDE), "--top", top] + [str(path) for path in files]
    return "\n".join(["read_verilog -sv -lib " + " ".join(str(path) for path in macros),
                      " ".join(words)])


def registers(miter_text):
    """Return the output signal and width of every register cell of the miter, by copy."""
    found = {"gold": {}, "gate": {}}
    cell = None
    for line in miter_text.splitlines():
        words = line.split()
        if words[:1] == ["cell"]:
            cell = {"type": words[1], "width": None, "q": None}
        elif cell is not None and words[:2] == ["parameter", "\\WIDTH"]:
            cell["width"] = int(words[2])
        elif cell is not None and words[:2] == ["connect", "\\Q"]:
            cell["q"] = line.split("\\Q", 1)[1].strip()
        elif cell is not None and words[:1] == ["end"]:
            if REGISTER.match(cell["type"]) and cell["q"] and cell["width"]:
                for copy in found:
                    if cell["q"].count(f"\\{copy}.") and not cell["q"].count("\\gold.") * \
                            cell["q"].count("\\gate."):
                        found[copy][cell["q"]] = cell["width"]
            cell = None
    return found


def equal_start(miter_text):
    """Add assumptions that every register pair of the two copies starts equal.

    A gold register and a gate register pair up when their outputs have the same name. Return
    the new text, the number of pairs and the number of registers left unpaired, which start
    free and so can only make the proof fail, never pass wrongly.
    """
    found = registers(miter_text)
    pairs = []
    for signal_text, width in found["gold"].items():
        partner = signal_text.replace("\\gold.", "\\gate.")
        if found["gate"].get(partner) == width:
            pairs.append((signal_text, partner, width))
    unpaired = len(found["gold"]) + len(found["gate"]) - 2 * len(pairs)
    cells = ["  wire $equal_start_first", "  cell $initstate $equal_start_first_cell",
             "    connect \\Y $equal_start_first", "  end"]
    for index, (gold, gate, width) in enumerate(pairs):
        cells += [
            f"  wire $equal_start_same_{index}",
            f"  cell $eq $equal_start_compare_{index}",
            "    parameter \\A_SIGNED 0", "    parameter \\B_SIGNED 0",
            f"    parameter \\A_WIDTH {width}", f"    parameter \\B_WIDTH {width}",
            "    parameter \\Y_WIDTH 1",
            f"    connect \\A {gold}", f"    connect \\B {gate}",
            f"    connect \\Y $equal_start_same_{index}", "  end",
            f"  cell $assume $equal_start_assume_{index}",
            f"    connect \\A $equal_start_same_{index}",
            "    connect \\EN $equal_start_first", "  end",
        ]
    lines = miter_text.splitlines()
    start = next(number for number, line in enumerate(lines) if line.startswith("module \\miter"))
    close = next(number for number in range(start, len(lines)) if lines[number] == "end")
    lines[close:close] = cells
    return "\n".join(lines) + "\n", len(pairs), unpaired


def run_session(command, folder, log_path, seconds):
    """Run a command in its own session so that a time-out also stops its solvers.

    Return the exit code, or None on a time-out.
    """
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True, env=dict(os.environ, TMPDIR="/tmp"))
        try:
            return process.wait(timeout=seconds)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def prove_build(top, build, product_file, mutant_file, work):
    """Prove `top` with the mutated file equal to the product on one build.

    Return (True, build) when the proof closes, else (False, detail).
    """
    files, defines = file_list(BUILDS[build])
    gate_files = [mutant_file if path == product_file else path for path in files]
    folder = work / build
    folder.mkdir(parents=True, exist_ok=True)
    started = time.monotonic()

    # Build the miter of the two copies
    miter_path = folder / "miter.il"
    script = folder / "miter.ys"
    script.write_text(MITER_SCRIPT.format(gold=read_command(files, defines, top),
                                          gate=read_command(gate_files, defines, top),
                                          top=top, output=miter_path))
    code = run_session(["yosys", "-q", "-l", str(folder / "miter.log"), "-s", str(script)],
                       folder, folder / "yosys.log", PROOF_SECONDS)
    if code != 0:
        return False, f"the miter did not build on the {build} build, see {folder}"

    # Make the copies start equal
    text, paired, unpaired = equal_start(miter_path.read_text())
    miter_path.write_text(text)
    print(f"proof of {top} ({build}): miter built in {time.monotonic() - started:.0f} s, "
          f"{paired} register pairs start equal, {unpaired} registers start free", flush=True)

    config = folder / "mutant.sby"
    config.write_text(SBY_CONFIG.format(miter=miter_path))
    log_path = folder / "proof.log"
    left = max(1, PROOF_SECONDS - int(time.monotonic() - started))
    code = run_session(["sby", "-f", "-d", str(folder / "work"), str(config)], folder,
                       log_path, left)
    seconds = time.monotonic() - started
    if code is None:
        return False, f"the proof timed out on the {build} build after {seconds:.0f} s"
    if code != 0 or "DONE (PASS" not in log_path.read_text():
        return False, f"the proof did not close on the {build} build, see {log_path}"
    print(f"proof of {top} ({build}): closed in {seconds:.0f} s", flush=True)
    return True, build


def prove(top, product_file, mutant_file, work):
    """Prove `top` with the mutated file equal to the product on both builds, by SymbiYosys.

    The two builds are proved at the same time. Both copies start from every pair of equal
    register states. Return (True, detail) when every proof closes, else (False, detail).
    """
    with concurrent.futures.ThreadPoolExecutor(max_workers=len(BUILDS)) as pool:
        jobs = [pool.submit(prove_build, top, build, product_file, mutant_file, work)
                for build in BUILDS]
        results = [job.result() for job in jobs]
    failed = [detail for closed, detail in results if not closed]
    if failed:
        return False, ", ".join(failed)
    return True, (f"SymbiYosys proves every output equal from every pair of equal register states "
                  f"on the {' and '.join(BUILDS)} builds")

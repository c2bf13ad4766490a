"""Mutant equivalence proofs"""

import os
import pathlib
import signal
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
BUILDS = {"full": "rtl/nsp.f", "reduced": "rtl/nsp_reduced.f"}
INCLUDE = ROOT / "rtl" / "common"
PROOF_SECONDS = 1200

# Both copies read undefined values as zero and start from the same register state (all zero),
# so a difference can only come from the mutated logic. Merging the logic that the copies share
# leaves the solver little more than the mutated cone.
SBY_CONFIG = """\
[options]
mode prove

[engines]
abc pdr

[script]
{gold}
hierarchy -top {top}
proc
flatten
setundef -zero
rename {top} gold
design -stash gold
{gate}
hierarchy -top {top}
proc
flatten
setundef -zero
rename {top} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
miter -equiv -flatten -make_assert gold gate miter
hierarchy -top miter
memory_map
opt
setundef -zero -init
"""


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
    """Return the Yosys command that reads one copy of the design below `top`."""
    words = ["read_slang", "-DSYNTHESIS"] + [f"-D{define}" for define in defines]
    words += ["-I", str(INCLUDE), "--top", top] + [str(path) for path in files]
    return " ".join(words)


def prove(top, product_file, mutant_file, work):
    """Prove `top` with the mutated file equal to the product on both builds, by SymbiYosys.

    Return (True, detail) when every proof closes, else (False, detail).
    """
    results = []
    for build, listing in BUILDS.items():
        files, defines = file_list(listing)
        gate_files = [mutant_file if path == product_file else path for path in files]
        gold = read_command(files, defines, top)
        gate = read_command(gate_files, defines, top)
        folder = work / build
        folder.mkdir(parents=True, exist_ok=True)
        config = folder / "mutant.sby"
        config.write_text(SBY_CONFIG.format(gold=gold, gate=gate, top=top))
        command = ["sby", "-f", "-d", str(folder / "work"), str(config)]

        # Run each proof in its own session so that a time-out also stops its solvers
        log_path = folder / "proof.log"
        with open(log_path, "w") as log:
            process = subprocess.Popen(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                       start_new_session=True,
                                       env=dict(os.environ, TMPDIR="/tmp"))
            try:
                process.wait(timeout=PROOF_SECONDS)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
                return False, f"the proof timed out on the {build} build"
        closed = process.returncode == 0 and "PASS" in log_path.read_text()
        if not closed:
            return False, f"the proof did not close on the {build} build, see {log_path}"
        results.append(build)
    return True, f"SymbiYosys proves every output equal on the {' and '.join(results)} builds"

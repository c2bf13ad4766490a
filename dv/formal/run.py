"""Run the SymbiYosys proofs, two at a time, and print a table of the results."""

import concurrent.futures
import os
import pathlib
import re
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
WORK = ROOT / "build" / "formal"
INCLUDES = [ROOT / "rtl" / "common", ROOT / "dv" / "formal"]
PACKAGES = ["rtl/pkg/nsp_pkg.sv", "rtl/pkg/nsp_reg_pkg.sv"]
WORKERS = 2

# A proof's wall-clock limit is LOAD_FACTOR times the seconds it took in a make formal run on the
# loaded machine, and at least MIN_SECONDS. The tests and mutants beside it run at a lower
# priority, so the factor only has to cover jobs of the same priority. A short proof gets at
# least five minutes, because cand_ring, 13 s alone, timed out at a limit of 60 s beside a
# layout run. NSP_PROOF_SECONDS sets one limit for every proof instead. A proof that times out or
# stays undecided fails the target.
LOAD_FACTOR = 3
MIN_SECONDS = 300
OVERRIDE = os.environ.get("NSP_PROOF_SECONDS")


class Proof:
    """One proof: a unit at small parameters with its checker bound in."""

    def __init__(self, name, top, sources, engine, seconds, depth=None, parameters=None,
                 cut=None, known=None, defines=None, wires=None, induction=None):
        self.name = name
        self.defines = defines or []
        self.seconds = seconds
        self.known = known
        self.cut = cut
        self.wires = wires
        self.top = top
        self.sources = [path for entry in sources for path in expand(entry)]
        self.engine = engine
        self.depth = depth
        self.induction = induction
        self.parameters = parameters or {}

    def mode(self):
        """Return the SymbiYosys mode, bounded when the proof gives a depth."""
        return "bmc" if self.depth else "prove"

    def steps(self):
        """Return the depth option: the bound of a bounded proof or the length of an induction."""
        steps = self.depth or self.induction
        return f"depth {steps}" if steps else ""

    def limit(self):
        """Return the wall-clock limit in seconds."""
        if OVERRIDE:
            return int(OVERRIDE)
        return max(MIN_SECONDS, LOAD_FACTOR * self.seconds)

    def reach(self):
        """Return the depth as the table states it."""
        if self.mode() == "bmc":
            return f"{self.depth} cycles"
        return f"unbounded, k={self.induction}" if self.induction else "unbounded"


def expand(entry):
    """Return the sources of a file list, or the file itself."""
    if not entry.endswith(".f"):
        return [entry]
    sources = []
    for line in (ROOT / entry).read_text().splitlines():
        words = line.split("//")[0].split()
        if words and words[0] == "-f":
            sources += expand(words[1])
        elif words and not words[0].startswith("+") and words[0] not in PACKAGES:
            sources.append(words[0])
    return sources


COMMON = ["rtl/common/nsp_ram_pkg.sv", "rtl/common/nsp_ram_1r1w.sv",
          "rtl/common/nsp_fifo_sync.sv", "rtl/common/nsp_rr_arbiter.sv"]
MACROS = expand("rtl/common_sim.f")
INGEST = ["rtl/common.f", "rtl/ingest.f", "dv/formal/nsp_ingest_window_check.sv"]
LOG_STORE = ["rtl/common/nsp_secded_pkg.sv", "rtl/common/nsp_ram_pkg.sv",
             "rtl/common/nsp_ram_1r1w.sv", "rtl/common/nsp_init_walk.sv",
             "dv/formal/abstract/nsp_secded_72_64_enc.sv",
             "dv/formal/abstract/nsp_secded_72_64_dec.sv", "rtl/ctrl/nsp_ctrl_log_store.sv",
             "dv/formal/nsp_ctrl_log_store_check.sv"]

# Longest first, so that two workers finish together. The seconds are each proof's time in a make
# formal run on the loaded machine. A proof with a known issue never closes, so its seconds are a
# third of the time that its attempt is given.
PROOFS = [
    # Cut the store and every column of the client output RAMs but the first, which holds each
    # beat's last flag and status. The order queues hold the proof's four reads in flight, and the
    # tag pool shrinks to those four tags. Counting from cycle 0, the pool is first full in cycle
    # 5, a read leaves the full pool in cycle 10 and its tag is handed out again in cycle 12, which
    # a bound of 13 cycles includes.
    Proof("mem_reorder", "nsp_mem_reorder",
          ["rtl/common.f", "rtl/mem.f", "dv/formal/nsp_mem_reorder_check.sv"], "smtbmc bitwuzla",
          1143, depth=13, parameters={"OrderDepth": 10}, defines=["NSP_PROOF_READ_TAGS=4"],
          cut=" ".join(["c:u_store.*"]
                       + [f"c:*u_out*gen_column?{digit}*" for digit in range(1, 10)])),
    # The tag pool proof has taken from 74 s alone to more than 1,011 s beside a full test run
    # on eight cores, so its time is set at 600 s rather than from one run.
    Proof("mem_tag_pool", "nsp_mem_read_issue",
          ["rtl/common.f", "rtl/mem.f", "dv/formal/nsp_mem_read_issue_check.sv"], "abc pdr", 600),

    # Keep one beam pair, so the store holds six keys. Cut both RAMs' read data, which the checker
    # ties to the last word written to the watched key by the lemma that ram_1r1w proves, and
    # use the codec abstraction that secded_codec justifies.
    Proof("log_store", "nsp_ctrl_log_store", LOG_STORE, "smtbmc yices", 30, induction=12,
          parameters={"BeamPairs": 1},
          wires="w:u_ram.gen_flops.read_data_q w:u_copy_ram.gen_flops.read_data_q"),
    Proof("ingest_window", "nsp_ingest_window", INGEST, "abc bmc3", 28, depth=16,
          parameters={"RecordDepth": 2}),
    Proof("ram_1r1w", "nsp_ram_1r1w",
          ["rtl/common/nsp_ram_pkg.sv", "rtl/common/nsp_ram_1r1w.sv",
           "dv/formal/nsp_ram_1r1w_check.sv"], "abc pdr", 16,
          parameters={"Width": 144, "Depth": 6}),
    Proof("secded_codec", "nsp_secded_check",
          ["rtl/common/nsp_secded_pkg.sv", "rtl/common/nsp_secded_72_64_enc.sv",
           "rtl/common/nsp_secded_72_64_dec.sv", "dv/formal/nsp_secded_check.sv"], "abc pdr", 1),
    Proof("ingest_counts", "nsp_ingest_window", INGEST, "abc pdr", 12,
          parameters={"RecordDepth": 2}, defines=["NSP_CHECK_COUNTS_ONLY"]),
    Proof("cand_ring", "nsp_cand_ring",
          COMMON + ["rtl/cand/nsp_cand_pkg.sv", "rtl/cand/nsp_cand_descriptor.sv",
                    "rtl/cand/nsp_cand_ring.sv", "dv/formal/nsp_cand_ring_check.sv"],
          "abc pdr", 10, parameters={"InflightDepth": 2}),
    Proof("ctrl_beam", "nsp_ctrl_beam",
          COMMON + ["rtl/ctrl/nsp_ctrl_beam.sv", "dv/formal/nsp_ctrl_beam_check.sv"], "abc pdr", 3),
    Proof("fifo_depth5", "nsp_fifo_sync", COMMON + ["dv/formal/nsp_fifo_sync_check.sv"],
          "abc pdr", 3, parameters={"Width": 4, "Depth": 5}),
    Proof("fifo_depth2", "nsp_fifo_sync", COMMON + ["dv/formal/nsp_fifo_sync_check.sv"],
          "abc pdr", 1, parameters={"Width": 4, "Depth": 2}),
    Proof("skid_buffer", "nsp_skid_buffer",
          ["rtl/common/nsp_skid_buffer.sv", "dv/formal/nsp_skid_buffer_check.sv"],
          "abc pdr", 1, parameters={"Width": 4}),
]

SBY_CONFIG = """\
[options]
mode {mode}
{depth}

[engines]
{engine}

[script]
{read}
prep -top {top}
"""


def read_command(proof):
    """Return the Yosys commands that read the unit and its checker.

    The RAM macro models are read first, so that the design keeps them as instances. The
    instances that a proof cuts become free outputs and unused inputs, which spares the solver
    arrays that its properties never read.
    """
    macros = "read_verilog -sv " + " ".join(str(ROOT / path) for path in MACROS)
    words = ["read_slang", "-DFORMAL", "-DSYNTHESIS", "-DNSP_REDUCED"]
    words += [f"-D{define}" for define in proof.defines]
    for folder in INCLUDES:
        words += ["-I", str(folder)]
    words += ["--top", proof.top]
    words += [f"-G{name}={value}" for name, value in proof.parameters.items()]
    words += [str(ROOT / path) for path in PACKAGES + proof.sources]
    commands = [macros, " ".join(words), f"hierarchy -top {proof.top}"]
    if proof.cut:
        commands.append(f"expose -evert {proof.cut}")
    if proof.wires:
        commands.append(f"expose -cut {proof.wires}")
    return "\n".join(commands)


def run_proof(proof):
    """Run one proof. Return (proof, result, seconds)."""
    folder = WORK / proof.name
    folder.mkdir(parents=True, exist_ok=True)
    config = folder / f"{proof.name}.sby"
    config.write_text(SBY_CONFIG.format(mode=proof.mode(), depth=proof.steps(),
                                        engine=proof.engine, read=read_command(proof),
                                        top=proof.top))
    log_path = folder / "sby.log"
    print(f"formal: start {proof.name} ({proof.top}, {proof.engine}, {proof.reach()}, "
          f"limit {proof.limit()} s)", flush=True)
    started = time.monotonic()
    command = ["sby", "-f", "-d", str(folder / "work"), str(config)]

    # Run each proof in its own session so that a time-out also stops its solvers
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True, env=dict(os.environ, TMPDIR="/tmp"))
        try:
            process.wait(timeout=proof.limit())
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return proof, "TIMEOUT", time.monotonic() - started
    seconds = time.monotonic() - started

    # An engine may find a counterexample and then fail to write its trace
    log = log_path.read_text()
    status = re.search(r"DONE \((\w+), rc=", log)
    if "returned FAIL" in log:
        return proof, "FAIL", seconds
    return proof, status.group(1) if status else "ERROR", seconds


def main(names):
    """Run the selected proofs, or all. Return 0 when every one passes."""
    proofs = [proof for proof in PROOFS if not names or proof.name in names]
    print(f"formal: {len(proofs)} proofs on {WORKERS} workers, logs in "
          f"{WORK.relative_to(ROOT)}", flush=True)
    started = time.monotonic()
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=WORKERS) as pool:
        for job in concurrent.futures.as_completed([pool.submit(run_proof, p) for p in proofs]):
            proof, result, seconds = job.result()
            results[proof.name] = (result, seconds)
            print(f"formal: {proof.name} {result} in {seconds:.0f} s", flush=True)

    # Print the closing table in proof order
    print(f"\n{'proof':<16} {'unit':<20} {'engine':<16} {'depth':<16} {'seconds':>7}  result")
    failures = 0
    known = 0
    for proof in proofs:
        result, seconds = results[proof.name]
        note = ""
        if proof.known and result == "PASS":
            note = " (listed as a known issue, so remove its mark)"
            failures += 1
        elif proof.known:
            note = f" (known issue: {proof.known})"
            known += 1
        else:
            failures += result != "PASS"
        print(f"{proof.name:<16} {proof.top:<20} {proof.engine:<16} {proof.reach():<16} "
              f"{seconds:>7.0f}  {result}{note}")
    minutes = (time.monotonic() - started) / 60
    passed = len(proofs) - failures - known
    print(f"formal: {passed} passed, {failures} failed, {known} known issues in {minutes:.1f} minutes")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))

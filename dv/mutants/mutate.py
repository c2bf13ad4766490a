"""Draw and run one-line RTL mutants.

These are deliberate test bugs. Each is applied to a copy of the tree, never to the product.

  mutate.py draw UNIT COUNT            append COUNT rows for rtl/UNIT to mutants.tsv (lines drawn
                                       with shuf)
  mutate.py prove [--jobs N] [ID ...]  prove the rows that carry a proof method and record the
                                       results for the run
  mutate.py run [--jobs N] [ID ...]    apply each row to a copy and run its test; fail on a
                                       survivor

A mutant counts as killed only where a test case fails on the mutant and passes on the unmutated
tree. The passes come from the results that the last test run recorded for the same tree, and
from a baseline run on an unmutated copy where no such result exists. A row with a proof method
must also be proved equal to the product, and fails if the proof does not close. The run takes
the proof results that `prove` recorded for the same tree and proves the other rows itself.

No row ever leaves the table. A row whose line is gone from its file is retired: it is reported
as retired and neither runs nor fails, and it no longer counts among the table's faults. A line
is looked for in the other files of its unit only when its own file is gone.

Tests run at a lower priority (nice) than the proofs, so that a proof's time limit does not
trip because simulators take its cores.
"""

import concurrent.futures
import json
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import time

import prove

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

import nsp_sim  # noqa: E402

TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
COLUMNS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "waiver", "proof"]
SHUF_SEED = "novara-sps mutant draw"
# Wall-clock limit of one row's test. The nsp_mem unit test takes about 20 minutes beside seven
# other rows since the ring's share spaces its beats 256 cycles apart.
TEST_SECONDS = 3600
TEST_NICE = "10"
PROOF_RESULTS = WORK / "proofs.json"
RETIRED = "retired, line gone"
BUILD_ERROR = re.compile(r"%Error(-[A-Z0-9]+)?: \S+\.s?vh?:\d+:\d+:|%Error: Exiting due to"
                         r"|model build failed")
MODELS = ROOT / "build" / "sim"
OBJECT_CACHE = ROOT / "build" / "ccache"

# Fixed operator list, tried in order on the drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<![<>=!-])>(?![>=])", ">="),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![&|~^])&(?![&])", "|"),
    (r"(?<![&|~^])\|(?![|])", "&"),
    (r"!(?!=)", ""),
    (r"~(?![&|^])", ""),
]

CONTROL_WORDS = re.compile(r"\b(if|case|else)\b|state|valid|ready|gnt|req|busy|done|full|empty|pending")
SKIP_LINE = re.compile(r"^\s*(//|`|import|localparam|parameter|typedef|module|endmodule|input|output|logic\s)"
                       r"|\|->|\|=>|NSP_ASSERT|NSP_COVER")


def read_table():
    """Return the rows of the mutant table."""
    if not TABLE.exists():
        return []
    rows = []
    for text in TABLE.read_text().splitlines()[1:]:
        if text.strip():
            rows.append(dict(zip(COLUMNS, text.split("\t"))))
    return rows


def write_table(rows):
    """Write the mutant table."""
    lines = ["\t".join(COLUMNS)]
    lines += ["\t".join(row.get(column, "") for column in COLUMNS) for row in rows]
    TABLE.write_text("\n".join(lines) + "\n")


def mutate_line(text):
    """Return the line with the first applicable operator changed, or None."""
    code = text.split("//")[0]
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, code)
        if match:
            return code[:match.start()] + replacement + code[match.end():] + text[len(code):]
    return None


def test_for(path):
    """Return the unit test that names the mutated module, or else the unit's test folder."""
    unit = path.parent.name
    folder = ROOT / "dv" / "tests" / "unit" / unit
    if not folder.is_dir():
        return ""
    tests = sorted(folder.glob("test_*.py"))
    for test in tests:
        if path.stem in test.read_text():
            return str(test.relative_to(ROOT))
    return str(folder.relative_to(ROOT))


def shuffled(items):
    """Shuffle with shuf and a fixed random source."""
    source = subprocess.run(["bash", "-c", f"yes '{SHUF_SEED}' | head -c 1000000"],
                            capture_output=True, check=True).stdout
    source_file = WORK / "shuf_source"
    WORK.mkdir(parents=True, exist_ok=True)
    source_file.write_bytes(source)
    result = subprocess.run(["shuf", f"--random-source={source_file}"], input="\n".join(items),
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def candidates(relative, lines, taken, keep=None):
    """Return the control and data lines of one file that a mutant may take, as FILE:LINE.

    With `keep` the draw is limited to those line numbers.
    """
    found = {"control": [], "data": []}
    depth = 0
    for number, text in enumerate(lines, start=1):

        # Skip assertion macros, whose arguments may span several lines
        code = text.split("//")[0]
        if depth > 0 or "`NSP_" in code:
            depth = max(0, depth + code.count("(") - code.count(")"))
            continue
        if SKIP_LINE.search(text) or (relative, str(number)) in taken:
            continue
        if keep is not None and number not in keep:
            continue
        if mutate_line(text) is None or not test_for(ROOT / relative):
            continue
        kind = "control" if CONTROL_WORDS.search(text) else "data"
        found[kind].append(f"{relative}:{number}")
    return found


def pick(found, count):
    """Return `count` shuffled picks from the candidate lines, half of them in control logic."""
    control_count = (count + 1) // 2
    picks = [("control", line) for line in shuffled(found["control"])[:control_count]]
    picks += [("data", line) for line in shuffled(found["data"])[:count - len(picks)]]
    return picks


def add_rows(rows, picks, texts):
    """Append the picked lines to the table rows, with texts read by file."""
    next_id = max([int(row["id"]) for row in rows], default=0) + 1
    for kind, place in picks:
        relative, number = place.rsplit(":", 1)
        text = texts[relative][int(number) - 1]
        rows.append({
            "id": str(next_id), "unit": pathlib.Path(relative).parent.name, "kind": kind,
            "file": relative, "line": number, "old": text.strip(),
            "new": mutate_line(text).strip(), "test": test_for(ROOT / relative), "waiver": "",
        })
        print(f"drew mutant {next_id} ({kind}): {relative}:{number}")
        next_id += 1


def draw(unit, count):
    """Append `count` new rows for `unit`, half of them in control logic."""
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    found = {"control": [], "data": []}
    texts = {}
    for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
        relative = str(path.relative_to(ROOT))
        texts[relative] = path.read_text().splitlines()
        for kind, lines in candidates(relative, texts[relative], taken).items():
            found[kind] += lines
    add_rows(rows, pick(found, count), texts)
    write_table(rows)


def make_copy(name):
    """Copy the tree that the tests read to build/mutants/NAME and return the copy."""
    copy = WORK / name
    shutil.rmtree(copy, ignore_errors=True)
    copy.mkdir(parents=True)

    # Copy pytest.ini as well, so that pytest takes the copy as its root and imports the build
    # helper from the copy rather than from the product tree
    for part in nsp_sim.TREE_PARTS:
        if (ROOT / part).is_file():
            shutil.copy(ROOT / part, copy / part)
        else:
            shutil.copytree(ROOT / part, copy / part,
                            ignore=shutil.ignore_patterns("__pycache__"))
    return copy


def test_environment(baseline, first_failure):
    """Return the environment of a test run in a copy.

    Every copy compiles through the product's object cache. A baseline copy has the product's
    sources, so it builds into and reuses the product's model folder. A mutant copy only reads
    the product's models and builds the mutated ones in its own folder, removed after the run.
    A run that stops at its first failing case also stops each bench at its first failing test.
    """
    environment = dict(os.environ, CCACHE_DIR=str(OBJECT_CACHE), NSP_SIM_BUILD_JOBS="2")
    environment["NSP_SIM_MODELS" if baseline else "NSP_SIM_SHARED"] = str(MODELS)
    environment[nsp_sim.FIRST_FAILURE] = "1" if first_failure else "0"
    return environment


def run_test(copy, test, first_failure, baseline):
    """Run one test in a copy and keep its log. Return (verdict, passed cases, failed cases).

    The verdict is "passed", "failed" or the reason that the run counts as neither.
    """
    log_path = WORK / f"{copy.name}.log"
    command = ["nice", "-n", TEST_NICE, sys.executable, "-m", "pytest", "-q", "-rA", "-p",
               "no:cacheprovider", test]
    if first_failure:
        command.insert(6, "-x")

    # Run the test in its own session so that a time-out also stops the simulator
    process = subprocess.Popen(command, cwd=copy, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                               text=True, start_new_session=True,
                               env=test_environment(baseline, first_failure))
    try:
        log, _ = process.communicate(timeout=TEST_SECONDS)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        log, _ = process.communicate()
        log_path.write_text(log)
        return "wall-clock time-out (not a kill)", set(), set()
    log_path.write_text(log)
    passed = set(re.findall(r"^PASSED (\S+)", log, re.MULTILINE))
    failed = set(re.findall(r"^(?:FAILED|ERROR) (\S+)", log, re.MULTILINE))
    if process.returncode == 0:
        return "passed", passed, failed

    # Count only failing tests as a kill, not an error in pytest itself or a failed build
    if process.returncode != 1:
        return f"pytest error {process.returncode} (not a kill)", passed, failed
    if BUILD_ERROR.search(log):
        return "does not build", passed, failed
    return "failed", passed, failed


def locate(root, row):
    """Return the file and line index of a row's old text in a tree, or the reason for none.

    The line is looked for nearest its recorded place in its own file. Only when that file is
    gone, after a split or a rename, is it looked for in the other files of the same unit. A
    copy of the text in another file that still exists beside the recorded one is a different
    line, so it is never taken. Two equally near copies of the line leave the place ambiguous.
    The reason is RETIRED for a line that is gone and a sentence for an ambiguous place.
    """
    target = root / row["file"]
    recorded = int(row["line"]) - 1
    places = []
    if target.exists():
        places = [(abs(number - recorded), target, number)
                  for number, text in enumerate(target.read_text().splitlines())
                  if text.strip() == row["old"]]
    if not target.exists():
        for path in sorted(target.parent.glob("*.sv")):
            if path != target:
                places += [(0, path, number)
                           for number, text in enumerate(path.read_text().splitlines())
                           if text.strip() == row["old"]]
    places.sort()
    if not places:
        return RETIRED
    if len(places) > 1 and places[0][0] == places[1][0]:
        return "no run, the line has two equally near places"
    return places[0][1], places[0][2]


def mutated_text(root, row):
    """Return the file that holds a row's line in a tree and its mutated text, or the reason
    for none."""
    place = locate(root, row)
    if isinstance(place, str):
        return place
    path, index = place
    lines = path.read_text().splitlines()
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    if path != root / row["file"]:
        print(f"mutant {row['id']}: line found in {path.relative_to(root)}:{index + 1}", flush=True)
    return path, "\n".join(lines) + "\n"


def covers(test, nodeid):
    """Return True when a test case belongs to a row's test, a folder, file or case."""
    return nodeid == test or nodeid.startswith((test + "/", test + "::", test + "["))


def recorded_baseline(test, cases):
    """Return the baseline of a test from the recorded cases of this tree, or None.

    A baseline is (verdict, passed cases, failed cases, every case with an outcome).
    """
    outcomes = {nodeid: case["outcome"] for nodeid, case in cases.items() if covers(test, nodeid)}
    if not outcomes:
        return None
    passed = {nodeid for nodeid, outcome in outcomes.items() if outcome == "passed"}
    failed = {nodeid for nodeid, outcome in outcomes.items() if outcome in ("failed", "error")}
    return "failed" if failed else "passed", passed, failed, set(outcomes)


def run_baseline(test, number):
    """Run a mutant test to the end on an unmutated copy. Return (test, baseline)."""
    verdict, passed, failed = run_test(make_copy(f"base{number}"), test, first_failure=False,
                                       baseline=True)
    log = (WORK / f"base{number}.log").read_text()
    known = set(re.findall(r"^(?:PASSED|FAILED|ERROR|XFAIL|XPASS|SKIPPED) (\S+)", log,
                           re.MULTILINE))
    return test, (verdict, passed, failed, known)


def run_one(row):
    """Apply one mutant to a copy and run its test. Return (id, verdict, failed cases)."""
    copy = make_copy(f"m{row['id']}")
    mutated = mutated_text(copy, row)
    if isinstance(mutated, str):
        return row["id"], mutated, set()
    path, text = mutated
    path.write_text(text)
    verdict, _, failed = run_test(copy, row["test"], first_failure=True, baseline=False)

    # Drop the mutated models, which no other run can use
    shutil.rmtree(copy / "build", ignore_errors=True)
    return row["id"], {"passed": "survived", "failed": "killed"}.get(verdict, verdict), failed


def run_proof(row):
    """Prove one mutant equal to the product. Return (id, closed, detail)."""
    work = WORK / f"proof{row['id']}"
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    mutated = mutated_text(ROOT, row)
    if isinstance(mutated, str):
        return row["id"], False, mutated
    path, text = mutated
    module = re.search(r"^module\s+(\w+)", text, re.MULTILINE)
    if row["proof"] != "sby" or not module:
        return row["id"], False, f"no proof for method {row['proof']} in {path.name}"
    mutant_file = work / path.name
    mutant_file.write_text(text)
    return row["id"], *prove.prove(module.group(1), path, mutant_file, work)


def proof_key(row):
    """Return the key under which a row's proof result is recorded, the whole row."""
    return "\t".join(row.get(column, "") for column in COLUMNS)


def read_proofs(tree):
    """Return the proof results that `prove` recorded for a tree, by row key, and the seconds
    that each row's proof took, by row id, from the record of any tree."""
    try:
        recorded = json.loads(PROOF_RESULTS.read_text())
    except (OSError, ValueError):
        return {}, {}
    seconds = recorded.get("seconds", {})
    if recorded.get("tree") != tree:
        return {}, seconds
    return {key: tuple(result) for key, result in recorded["rows"].items()}, seconds


def prove_rows(ids, workers):
    """Prove the selected rows that carry a proof method and record the results.

    Return 0 when every proof closes.
    """
    rows = [row for row in read_table()
            if row.get("proof") and (not ids or row["id"] in ids)
            and locate(ROOT, row) != RETIRED]
    tree = nsp_sim.tree_digest()

    # Start the longest proofs first, by their last times, and a row without one ahead of all
    _, seconds = read_proofs(tree)
    rows.sort(key=lambda row: -seconds.get(row["id"], float("inf")))
    started = time.monotonic()
    print(f"mutants: {len(rows)} proofs on {workers} workers, two builds each, in the order "
          f"{', '.join(row['id'] for row in rows)}", flush=True)
    def timed_proof(row):
        begun = time.monotonic()
        return *run_proof(row), time.monotonic() - begun

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        jobs = {pool.submit(timed_proof, row): row for row in rows}
        for job in concurrent.futures.as_completed(jobs):
            name, closed, detail, taken = job.result()
            results[proof_key(jobs[job])] = (closed, detail)
            seconds[name] = round(taken)
            minutes = (time.monotonic() - started) / 60
            print(f"[{minutes:5.1f} min] proof of mutant {name}: "
                  f"{'closed' if closed else 'open'}, {detail}", flush=True)
    WORK.mkdir(parents=True, exist_ok=True)
    PROOF_RESULTS.write_text(json.dumps({"tree": tree, "rows": results, "seconds": seconds},
                                        indent=1))
    failures = sum(not closed for closed, _ in results.values())
    minutes = (time.monotonic() - started) / 60
    print(f"mutants: {len(rows) - failures} proofs closed, {failures} open in "
          f"{minutes:.1f} minutes", flush=True)
    return 1 if failures else 0


def needs_run(result, baseline):
    """Return True when a killed mutant fails only cases that the recorded baseline lacks."""
    verdict, failed = result
    _, passed, _, known = baseline
    return verdict == "killed" and not failed & passed and bool(failed - known)


def verdict_of(row, result, baseline, proof):
    """Return the final verdict of one row and whether it passes."""
    verdict, failed = result
    baseline_verdict, baseline_passed, _, _ = baseline
    if verdict == "killed" and not failed:
        verdict = "no kill, the log names no failing test case"
    elif verdict == "killed" and baseline_verdict not in ("passed", "failed"):
        verdict = f"no kill, the baseline run ended with {baseline_verdict}"
    elif verdict == "killed" and not failed & baseline_passed:
        verdict = f"no kill, {', '.join(sorted(failed))} does not pass on the product"
    if row.get("proof"):
        closed, detail = proof
        if verdict == "survived" and closed:
            return f"survived, proved equivalent: {detail}", True
        if verdict == "killed" and closed:
            return f"killed, yet {detail}", False
        return f"{verdict}, proof failed: {detail}", False
    if verdict == "survived" and row["waiver"]:
        return f"survived, waived: {row['waiver']}", True
    return verdict, verdict == "killed"


def run_pool(workers, proofs, baseline_tests, mutant_rows, rows, started):
    """Run proofs, baselines and mutants on a pool. Return baselines, verdicts and proofs.

    The jobs start in the order given. The mutants of a test whose baseline runs here start
    when that baseline has ended, so they find the unmutated models built and their objects in
    the cache.
    """
    baselines = {}
    verdicts = {}
    proved = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=workers) as pool:
        jobs = {pool.submit(run_proof, row): "proof" for row in proofs}
        jobs.update({pool.submit(run_baseline, test, number): "baseline"
                     for number, test in enumerate(baseline_tests)})
        jobs.update({pool.submit(run_one, row): "mutant" for row in mutant_rows})
        pending = set(jobs)
        while pending:
            done, pending = concurrent.futures.wait(
                pending, return_when=concurrent.futures.FIRST_COMPLETED)
            for job in done:
                minutes = (time.monotonic() - started) / 60
                if jobs[job] == "baseline":
                    test, baseline = job.result()
                    baselines[test] = baseline
                    verdict, _, failed, _ = baseline
                    detail = f", failing {', '.join(sorted(failed))}" if failed else ""
                    print(f"[{minutes:5.1f} min] baseline {test}: {verdict}{detail}", flush=True)

                    # Start the test's mutants
                    for row in rows:
                        if row["test"] == test:
                            mutant = pool.submit(run_one, row)
                            jobs[mutant] = "mutant"
                            pending.add(mutant)
                elif jobs[job] == "mutant":
                    name, verdict, failed = job.result()
                    verdicts[name] = (verdict, failed)
                    print(f"[{minutes:5.1f} min] mutant {name}: {verdict}", flush=True)
                else:
                    name, closed, detail = job.result()
                    proved[name] = (closed, detail)
                    print(f"[{minutes:5.1f} min] proof of mutant {name}: "
                          f"{'closed' if closed else 'open'}, {detail}", flush=True)
    return baselines, verdicts, proved


def run(ids, workers):
    """Run the selected mutants and proofs in parallel and fail on any unwaived survivor.

    A test's baseline comes from the results that the test run recorded for this tree. A test
    without them runs once on an unmutated copy. So does a test whose mutant fails only cases
    that the recorded results lack. The longest tests start first.
    """
    selected = [row for row in read_table() if not ids or row["id"] in ids]
    if not selected:
        print("mutants: the table has no rows to run")
        return 1
    retired = {row["id"] for row in selected if locate(ROOT, row) == RETIRED}
    rows = [row for row in selected if row["id"] not in retired]
    tests = sorted({row["test"] for row in rows})
    started = time.monotonic()
    tree = nsp_sim.tree_digest()

    # Take the proof results that `prove` recorded for this tree
    recorded_proofs, _ = read_proofs(tree)
    earlier = {row["id"]: recorded_proofs[proof_key(row)] for row in rows
               if row.get("proof") and proof_key(row) in recorded_proofs}
    for name, (closed, detail) in earlier.items():
        print(f"mutants: proof of mutant {name} taken from the proof run, "
              f"{'closed' if closed else 'open'}, {detail}", flush=True)
    proofs = [row for row in rows if row.get("proof") and row["id"] not in earlier]

    # Take the baselines that the test run recorded for this tree
    cases = nsp_sim.read_results(tree)
    recorded = {test: recorded_baseline(test, cases) for test in tests}
    recorded = {test: baseline for test, baseline in recorded.items() if baseline}
    for test, (_, passed, _, known) in sorted(recorded.items()):
        print(f"mutants: baseline {test} taken from the test run, {len(passed)} of {len(known)} "
              f"cases passed", flush=True)
    missing = [test for test in tests if test not in recorded]

    # Start the longest tests first, by the durations of the last test run on any tree
    durations = {nodeid: case["seconds"] for nodeid, case in nsp_sim.read_results(None).items()}

    def expected_seconds(test):
        return sum(seconds for nodeid, seconds in durations.items() if covers(test, nodeid))

    # A row with a proof or a waiver survives and runs its whole test, so it starts first
    def expected_order(row):
        return not (row.get("proof") or row["waiver"]), -expected_seconds(row["test"])

    missing.sort(key=expected_seconds, reverse=True)
    ready = sorted((row for row in rows if row["test"] in recorded), key=expected_order)
    print(f"mutants: {len(rows)} mutants, {len(retired)} retired rows, {len(missing)} baseline "
          f"runs and {len(proofs)} proofs on {workers} workers", flush=True)
    baselines, verdicts, proved = run_pool(workers, proofs, missing, ready, rows, started)
    baselines.update(recorded)
    proved.update(earlier)

    # Run the baselines that a kill needs and the recorded results lack
    rerun = sorted({row["test"] for row in rows
                    if row["test"] in recorded
                    and needs_run(verdicts[row["id"]], baselines[row["test"]])})
    if rerun:
        print(f"mutants: {len(rerun)} baseline runs for cases that the test run did not record",
              flush=True)
        more, _, _ = run_pool(workers, [], rerun, [], [], started)
        baselines.update(more)

    # Report in table order
    failures = 0
    print("mutants: results")
    for row in selected:
        if row["id"] in retired:
            print(f"mutant {row['id']} ({row['file']}:{row['line']}): {RETIRED}")
            continue
        verdict, passed = verdict_of(row, verdicts[row["id"]], baselines[row["test"]],
                                     proved.get(row["id"]))
        print(f"mutant {row['id']} ({row['file']}:{row['line']}): {verdict}")
        if not passed:
            failures += 1
    minutes = (time.monotonic() - started) / 60
    print(f"mutants: {len(rows) - failures} passed, {failures} failed, {len(retired)} retired in "
          f"{minutes:.1f} minutes")
    return 1 if failures else 0


def default_jobs():
    """Return the number of cores that this process may use."""
    return len(os.sched_getaffinity(0)) if hasattr(os, "sched_getaffinity") else os.cpu_count()


if __name__ == "__main__":
    if len(sys.argv) >= 4 and sys.argv[1] == "draw":
        draw(sys.argv[2], int(sys.argv[3]))
    elif len(sys.argv) >= 2 and sys.argv[1] in ("run", "prove"):
        arguments = sys.argv[2:]
        jobs = default_jobs()
        if arguments[:1] == ["--jobs"] and len(arguments) >= 2:
            jobs = int(arguments[1])
            arguments = arguments[2:]
        command = run if sys.argv[1] == "run" else prove_rows
        sys.exit(command(arguments, max(1, jobs)))
    else:
        print(__doc__)
        sys.exit(2)

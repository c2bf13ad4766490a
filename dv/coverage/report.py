"""Line, branch and cover point figures of the shipped RTL from the last test run."""

import argparse
import collections
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

import nsp_sim  # noqa: E402

LIMIT = 90.0
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.tsv"
COVER_POINTS = ROOT / "dv" / "coverage" / "cover_points.tsv"


def shipped_files():
    """Return the RTL files of the full build, relative to the root."""
    return {nsp_sim.relative(path) for path in nsp_sim.file_list("rtl/nsp.f")}


def function_lines(path, name):
    """Return the first and last line of a function in an RTL file."""
    lines = (ROOT / path).read_text().splitlines()
    pattern = re.compile(rf"^\s*function\b.*\b{re.escape(name)}\s*\(")
    for number, text in enumerate(lines, 1):
        if pattern.match(text):
            for last, closing in enumerate(lines[number:], number + 1):
                if closing.strip().startswith("endfunction"):
                    return number, last
    sys.exit(f"coverage: no function {name} in {path}")


def read_exclusions():
    """Return (file, first line, last line, reason) rows; every row needs a reason.

    The lines column is a range (10-20), a function (function name) or the whole file (*).
    """
    rows = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 3 or not fields[2].strip() or not (ROOT / fields[0]).is_file():
            sys.exit(f"coverage: {EXCLUSIONS.name} line {number} is not file, lines, reason")
        if fields[1] == "*":
            first, last = 1, 1 << 30
        elif fields[1].startswith("function "):
            first, last = function_lines(fields[0], fields[1].split()[1])
        else:
            first, _, last = fields[1].partition("-")
            first, last = int(first), int(last or first)
        rows.append((fields[0], first, last, fields[2]))
    return rows


def excluded(rows, path, line):
    return any(path == file and first <= line <= last for file, first, last, _ in rows)


def merge(data, info):
    """Merge the run files into one lcov file with verilator_coverage."""
    command = ["verilator_coverage", "--write-info", str(info)] + [str(path) for path in data]
    subprocess.run(command, check=True, stdout=subprocess.DEVNULL)


def parse_info(info):
    """Return {file: ({line: hits}, {(line, block, branch): hits})} from an lcov file."""
    files = {}
    current = None
    for text in info.read_text().splitlines():
        key, _, value = text.partition(":")
        if key == "SF":
            current = files.setdefault(value, ({}, {}))
        elif key == "DA":
            line, hits = value.split(",")[:2]
            current[0][int(line)] = current[0].get(int(line), 0) + int(hits)
        elif key == "BRDA":
            line, block, branch, hits = value.split(",")
            point = (int(line), block, branch)
            current[1][point] = current[1].get(point, 0) + (0 if hits == "-" else int(hits))
        elif key in ("TN", "BRF", "BRH", "LF", "LH", "FN", "FNDA", "FNF", "FNH") or \
                text == "end_of_record":
            continue
        else:
            sys.exit(f"coverage: unparsed line in {info.name}: {text}")
    return files


def user_points(data):
    """Return {module.label: hits} of the cover properties, summed over the run files."""
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    points = collections.Counter()
    for path in data:
        for text in path.read_text().splitlines():
            match = pattern.match(text)
            if not match:
                continue
            fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01")
                          if "\x02" in part)
            page = fields.get("page", "")
            if page.startswith("v_user/"):
                # Verilator names a module specialized by its parameters module__N<n>
                module = page.split("/", 1)[1].split("__", 1)[0]
                points[module + "." + fields.get("o", "")] += int(match.group(2))
    return points


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--data", default=str(nsp_sim.COVERAGE))
    arguments = parser.parse_args()

    data = sorted(pathlib.Path(arguments.data).glob("*.dat"))
    if not data:
        sys.exit(f"coverage: no run files in {arguments.data}; run make test first")
    print(f"coverage: merging {len(data)} run files", flush=True)
    info = pathlib.Path(arguments.data) / "merged.info"
    merge(data, info)
    files = parse_info(info)
    shipped = shipped_files()
    exclusions = read_exclusions()

    # Sum lines and branches per unit
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    missed = []
    for path, (lines, branches) in sorted(files.items()):
        if path not in shipped:
            continue
        unit = pathlib.Path(path).parts[1]
        for line, hits in lines.items():
            if excluded(exclusions, path, line):
                continue
            units[unit][0] += 1
            units[unit][1] += hits > 0
            if not hits:
                missed.append(f"{path}:{line}")
        for (line, _, _), hits in branches.items():
            if excluded(exclusions, path, line):
                continue
            units[unit][2] += 1
            units[unit][3] += hits > 0
    # A file without procedural code has no points, but every unit must have some
    for path in sorted(shipped - set(files)):
        print(f"coverage: no points in {path}")
    absent = sorted({pathlib.Path(path).parts[1] for path in shipped} - set(units))
    for unit in absent:
        print(f"coverage: no test instrumented unit {unit}")

    # Print the table
    print(f"{'Unit':<10} {'Lines':>14} {'Line %':>7} {'Branches':>14} {'Branch %':>9}")
    total = [0, 0, 0, 0]
    for unit, counts in sorted(units.items()):
        total = [a + b for a, b in zip(total, counts)]
        print(f"{unit:<10} {counts[1]:>6}/{counts[0]:<7} {100 * counts[1] / max(counts[0], 1):>7.1f}"
              f" {counts[3]:>6}/{counts[2]:<7} {100 * counts[3] / max(counts[2], 1):>9.1f}")
    line_share = 100 * total[1] / max(total[0], 1)
    branch_share = 100 * total[3] / max(total[2], 1)
    print(f"{'total':<10} {total[1]:>6}/{total[0]:<7} {line_share:>7.1f}"
          f" {total[3]:>6}/{total[2]:<7} {branch_share:>9.1f}")
    (pathlib.Path(arguments.data) / "missed_lines.txt").write_text("\n".join(missed) + "\n")

    # Check the named cover points
    hits = user_points(data)
    never = []
    for number, line in enumerate(COVER_POINTS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        name = line.split("\t")[0]
        if name not in hits:
            never.append(f"{name} (not instrumented)")
        elif not hits[name]:
            never.append(name)
    print(f"coverage: {len(hits)} cover points instrumented, {len(never)} named points never hit")
    for name in never:
        print(f"  never hit: {name}")

    failed = absent or never or line_share < LIMIT or branch_share < LIMIT
    print(f"coverage: {'FAILED' if failed else 'passed'}, lines {line_share:.1f}%, branches "
          f"{branch_share:.1f}% against {LIMIT:.0f}%")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

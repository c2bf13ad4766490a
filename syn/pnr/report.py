#!/usr/bin/env python3
"""Layout results per unit"""

import json
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
LINE_PATTERNS = {
    "corner": re.compile(r"^corner (\w+) setup_ps (-?[0-9.]+) hold_ps (-?[0-9.]+)$"),
    "nets": re.compile(r"^nets (\d+) unrouted (\d+)$"),
}
METRICS = {
    "cells": ("6_report.json", "finish__design__instance__count__stdcell"),
    "macros": ("6_report.json", "finish__design__instance__count__macros"),
    "area": ("6_report.json", "finish__design__instance__area"),
    "utilization": ("6_report.json", "finish__design__instance__utilization"),
    "drc": ("5_2_route.json", "detailedroute__route__drc_errors"),
    "power": ("6_report.json", "finish__power__total"),
}


def fail(message):
    print(f"report: {message}", file=sys.stderr)
    sys.exit(1)


def read_signoff(path):
    """Return the slack per corner and the net counts of one signoff report."""
    if not path.is_file():
        fail(f"missing {path}")
    slack = {}
    nets = None
    for line in path.read_text().splitlines():
        corner = LINE_PATTERNS["corner"].match(line)
        counts = LINE_PATTERNS["nets"].match(line)
        if corner:
            slack[corner.group(1)] = (float(corner.group(2)), float(corner.group(3)))
        elif counts:
            nets = (int(counts.group(1)), int(counts.group(2)))
        else:
            fail(f"unparsed line in {path}: {line!r}")
    if set(slack) != set(CORNERS) or nets is None:
        fail(f"{path} lacks a corner or the net counts")
    return slack, nets


def read_metrics(logs):
    """Return the figures that the flow's metric files hold for one run."""
    values = {}
    loaded = {}
    for name, (file_name, key) in METRICS.items():
        path = logs / file_name
        if path not in loaded:
            if not path.is_file():
                fail(f"missing {path}")
            loaded[path] = json.loads(path.read_text())
        if key not in loaded[path]:
            fail(f"{path} has no {key}")
        values[name] = loaded[path][key]
    return values


def main(runs):
    if not runs:
        fail("no run folders given")
    header = ("unit", "build", "cells", "macros", "area_um2", "util_%", "WC_setup_ps",
              "WC_hold_ps", "BC_setup_ps", "BC_hold_ps", "drc", "unrouted", "power_mW")
    rows = []
    passed = True
    for run in map(pathlib.Path, runs):
        build, unit = run.parts[-2], run.parts[-1]
        nickname = f"{unit}_{build}"
        print(f"report: reading {run}", flush=True)
        metrics = read_metrics(run / "logs" / "asap7" / nickname / "base")
        slack, (nets, unrouted) = read_signoff(run / "reports" / "asap7" / nickname / "base"
                                               / "6_signoff.rpt")
        rows.append((unit, build, metrics["cells"], metrics["macros"],
                     f"{metrics['area']:.1f}", f"{100 * metrics['utilization']:.1f}",
                     *(f"{slack[corner][index]:.1f}" for corner in CORNERS for index in (0, 1)),
                     metrics["drc"], unrouted, f"{1000 * metrics['power']:.2f}"))
        clean = metrics["drc"] == 0 and unrouted == 0 and nets > 0
        clean = clean and all(value >= 0 for pair in slack.values() for value in pair)
        passed = passed and clean
    widths = [max(len(str(row[column])) for row in [header] + rows) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(value).rjust(width) for value, width in zip(row, widths)))
    if not passed:
        fail("a unit has negative slack, a DRC violation or an unrouted net")
    print("report: every unit routed and met timing at both corners")


if __name__ == "__main__":
    main(sys.argv[1:])

#!/usr/bin/env python3
"""Layout results per unit"""

import json
import pathlib
import re
import sys

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold", "recovery", "removal")
SLACK = r"(-?[0-9.]+|-)"
LINE_PATTERNS = {
    "corner": re.compile(r"^corner (\w+) insertion_ps (-?[0-9.]+) setup_ps " + SLACK
                         + r" hold_ps " + SLACK + r" recovery_ps " + SLACK + r" removal_ps " + SLACK
                         + r"$"),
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


class MissingResult(Exception):
    """A run lacks a report, a figure or a parsable line."""


def fail(message):
    raise MissingResult(message)


def read_signoff(path):
    """Return the insertion delay and the slack of each check per corner, and the net counts of one
    signoff report. A check that no path has is None."""
    if not path.is_file():
        fail(f"missing {path}")
    slack = {}
    nets = None
    for line in path.read_text().splitlines():
        corner = LINE_PATTERNS["corner"].match(line)
        counts = LINE_PATTERNS["nets"].match(line)
        if corner:
            slack[corner.group(1)] = {
                "insertion": float(corner.group(2)),
                **{check: None if value == "-" else float(value)
                   for check, value in zip(CHECKS, corner.group(3, 4, 5, 6))},
            }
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
        print("report: no run folders given", file=sys.stderr)
        sys.exit(1)
    header = ("unit", "build", "cells", "macros", "area_um2", "util_%",
              *(f"{corner}_{check}_ps" for corner in CORNERS for check in ("insertion",) + CHECKS),
              "drc", "unrouted", "power_mW")
    rows = []
    failed = []
    for run in map(pathlib.Path, runs):
        build, unit = run.parts[-2], run.parts[-1]
        nickname = f"{unit}_{build}"
        print(f"report: reading {run}", flush=True)
        try:
            # A run whose flow or sign-off failed leaves no marker, while its folder can still
            # hold the reports of an earlier run
            if not (run / "signoff.done").is_file():
                fail(f"missing {run / 'signoff.done'}")
            metrics = read_metrics(run / "logs" / "asap7" / nickname / "base")
            slack, (nets, unrouted) = read_signoff(run / "reports" / "asap7" / nickname / "base"
                                                   / "6_signoff.rpt")
        except MissingResult as error:
            print(f"report: {unit} has no finished layout, {error}", flush=True)
            failed.append(unit)
            continue
        rows.append((unit, build, metrics["cells"], metrics["macros"],
                     f"{metrics['area']:.1f}", f"{100 * metrics['utilization']:.1f}",
                     *("-" if slack[corner][check] is None else f"{slack[corner][check]:.1f}"
                       for corner in CORNERS for check in ("insertion",) + CHECKS),
                     metrics["drc"], unrouted, f"{1000 * metrics['power']:.2f}"))
        clean = metrics["drc"] == 0 and unrouted == 0 and nets > 0
        if metrics["drc"] != 0 or unrouted != 0:
            print(f"report: {unit} has {metrics['drc']} DRC violations and {unrouted} unrouted "
                  "nets", flush=True)
        for corner in CORNERS:
            for check in CHECKS:
                value = slack[corner][check]
                if value is None or value < 0:
                    print(f"report: {unit} {corner} {check} slack "
                          f"{'missing' if value is None else f'{value:.1f} ps'}", flush=True)
                    clean = False
        if not clean:
            failed.append(unit)
    widths = [max(len(str(row[column])) for row in [header] + rows) for column in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(value).rjust(width) for value, width in zip(row, widths)), flush=True)
    if failed:
        print(f"report: {len(failed)} of {len(runs)} units failed: {' '.join(failed)}",
              file=sys.stderr)
        sys.exit(1)
    print("report: every unit routed and met setup, hold, recovery and removal at both corners")


if __name__ == "__main__":
    main(sys.argv[1:])

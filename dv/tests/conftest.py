"""Test order and recorded results"""

import pytest

import nsp_sim

# Folders in the order their tests start when no earlier run gave their durations. Top-level
# tests simulate the whole block and take longest.
FOLDER_RANKS = ["dv/tests/top", "dv/tests/unit", "dv/model"]


def outcome_of(reports):
    """Return the outcome of one test case from the reports of its phases."""
    if any(report.failed for report in reports):
        return "failed" if any(report.when == "call" and report.failed for report in reports) \
            else "error"
    call = [report for report in reports if report.when == "call"]
    if not call:
        return "skipped"
    if hasattr(call[0], "wasxfail"):
        return "xfailed" if call[0].skipped else "xpassed"
    return "skipped" if call[0].skipped else "passed"


class Results:
    """Record the outcome and duration of every case of the session for the current tree."""

    def __init__(self):
        self.tree = nsp_sim.tree_digest()
        self.reports = {}

    def pytest_runtest_logreport(self, report):
        self.reports.setdefault(report.nodeid, []).append(report)

    def pytest_sessionfinish(self, session):
        cases = {nodeid: {"outcome": outcome_of(reports),
                          "seconds": round(sum(report.duration for report in reports), 1)}
                 for nodeid, reports in self.reports.items()}
        if cases:
            nsp_sim.write_results(self.tree, cases)
            print(f"\nrecorded {len(cases)} test results in {nsp_sim.relative(nsp_sim.RESULTS)}")


LONG = "long"


def pytest_configure(config):
    config.addinivalue_line("markers", f"{LONG}: case past the CI time budget, run with -m {LONG}")

    # Record only in the controller, which sees the reports of every xdist worker
    if not hasattr(config, "workerinput"):
        config.pluginmanager.register(Results(), "nsp_results")


@pytest.hookimpl(optionalhook=True)
def pytest_configure_node(node):
    # Give every worker the controller's durations, so that all workers collect in one order
    node.workerinput["nsp_durations"] = recorded_durations()


def recorded_durations():
    """Return the seconds of every case recorded by an earlier run, on any tree."""
    return {nodeid: case["seconds"] for nodeid, case in nsp_sim.read_results(None).items()}


def folder_rank(nodeid):
    for rank, folder in enumerate(FOLDER_RANKS):
        if nodeid.startswith(folder + "/"):
            return rank
    return len(FOLDER_RANKS)


def file_of(nodeid):
    return nodeid.split("::")[0]


def deselect_long(config, items):
    # Deselect long cases unless the marker expression names them, so CI never runs them
    if LONG in (config.getoption("markexpr") or ""):
        return
    kept = [item for item in items if LONG not in item.keywords]
    deselected = [item for item in items if LONG in item.keywords]
    if deselected:
        config.hook.pytest_deselected(items=deselected)
        items[:] = kept


def pytest_collection_modifyitems(config, items):
    """Deselect the long cases, then order the cases of an xdist run so that the longest start
    first.

    Cases with a recorded duration run longest first after the cases without one, which are
    new and ordered by folder. The lead case of each file goes ahead of the rest and starts the
    file's model build at once, so that the workers do not all wait for the same build.
    """
    deselect_long(config, items)
    if not hasattr(config, "workerinput"):
        return
    durations = config.workerinput.get("nsp_durations", {})

    def expected(item):
        seconds = durations.get(item.nodeid)
        if seconds is None:
            return (0, folder_rank(item.nodeid), 0.0)
        return (1, 0, -seconds)

    ordered = sorted(items, key=expected)
    leads = {}
    for item in ordered:
        leads.setdefault(file_of(item.nodeid), item)
    lead_ids = {id(item) for item in leads.values()}
    items[:] = list(leads.values()) + [item for item in ordered if id(item) not in lead_ids]

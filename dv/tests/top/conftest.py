"""Long top-level cases"""

LONG = "long"


def pytest_configure(config):
    config.addinivalue_line("markers", f"{LONG}: top-level case past the CI time budget, run "
                                       f"with -m {LONG}")


def pytest_collection_modifyitems(config, items):
    # Deselect long cases unless the marker expression names them, so CI never runs them
    if LONG in (config.getoption("markexpr") or ""):
        return
    kept = [item for item in items if LONG not in item.keywords]
    deselected = [item for item in items if LONG in item.keywords]
    if deselected:
        config.hook.pytest_deselected(items=deselected)
        items[:] = kept

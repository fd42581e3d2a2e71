"""Known issues run and report as xfail, and one that passes is listed at the end of the run.

Tests marked full (long runs, the several-MB case among them) are left out of the default selection,
which is the CI subset. Select them with -m full or with CPS_FULL=1."""

import os

import pytest

LONG_MARKERS = ("full", "mb")


def pytest_configure(config):
    config.addinivalue_line("markers", "full: long top-level run, outside the default (CI) selection")
    config.addinivalue_line("markers", "mb: a transfer of several MB, kept short with a fast host")


def pytest_collection_modifyitems(config, items):
    for item in items:
        marker = item.get_closest_marker("known_issue")
        if marker is not None:
            reason = marker.kwargs.get("reason") or (marker.args[0] if marker.args else "known issue")
            item.add_marker(pytest.mark.xfail(reason=f"known issue: {reason}", strict=False))
    expression = config.getoption("markexpr") or ""
    if os.environ.get("CPS_FULL") or any(name in expression for name in LONG_MARKERS):
        return
    kept, dropped = [], []
    for item in items:
        (dropped if item.get_closest_marker("full") else kept).append(item)
    if dropped:
        config.hook.pytest_deselected(items=dropped)
        items[:] = kept


def pytest_terminal_summary(terminalreporter):
    passed = [r.nodeid for r in terminalreporter.stats.get("xpassed", [])
              if "known issue" in str(getattr(r, "wasxfail", ""))]
    if passed:
        terminalreporter.section("known issues that passed")
        for nodeid in passed:
            terminalreporter.write_line(f"PASSED known issue: {nodeid}")

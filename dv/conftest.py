# ============================================================================
# conftest.py : pytest setup and known-issue checks
# ============================================================================

import sys
from pathlib import Path

import pytest

DV = Path(__file__).resolve().parent
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

import sim  # noqa: E402


# The longest simulations start first, longest first, so that the parallel
# workers do not end on one long test.
LONG_TESTS = (
    "test_lane_path[long_orbit_wraps]",
    "test_latency.py::test_latency",
    "test_chain_more[commits_along_chain]",
    "test_clears[bcr_errors_saturate]",
    "test_commit_traffic[commits_hcal]",
    "test_selector[no_dead_time]",
    "test_commit_traffic[commits_selector]",
    "test_cluster_path[no_dead_time]",
    "test_commit_traffic[commits_ecal]",
    "test_spy_smoke",
)


def _long_first(item) -> int:
    for rank, name in enumerate(LONG_TESTS):
        if name in item.nodeid:
            return rank
    return len(LONG_TESTS)


def _long_between_short(items) -> list:
    """Long tests in rank order, each followed by one short test.

    Every xdist worker is handed two tests at a time and runs the second only
    after the first, so two long tests side by side in the list would run one
    after the other on the same worker.
    """
    ordered = sorted(items, key=_long_first)
    count = sum(1 for item in ordered if _long_first(item) < len(LONG_TESTS))
    long_tests, short_tests = ordered[:count], ordered[count:]
    mixed = []
    for position, item in enumerate(long_tests):
        mixed.append(item)
        if position < len(short_tests):
            mixed.append(short_tests[position])
    return mixed + short_tests[len(long_tests):]


def pytest_collection_modifyitems(config, items):
    """Refuse an xfail whose reason is not a line of the known-issues list."""
    items[:] = _long_between_short(items)
    issues = None
    unknown = []
    for item in items:
        for marker in item.iter_markers(name="xfail"):
            reason = marker.kwargs.get("reason", marker.args[1] if len(marker.args) > 1 else "")
            if issues is None:
                issues = sim.known_issues()
            if not reason or not any(reason.strip() in line for line in issues):
                unknown.append(f"{item.nodeid}: {reason!r}")
    if unknown:
        raise pytest.UsageError(
            f"xfail reasons not found in {sim.KNOWN_ISSUES.relative_to(sim.ROOT)}:\n  "
            + "\n  ".join(unknown))

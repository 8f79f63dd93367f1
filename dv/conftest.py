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


# Simulations of more than a minute start first, so that the parallel workers
# do not end on one long test.
LONG_TESTS = (
    "test_lane_path[long_orbit_wraps]",
    "test_clears[bcr_errors_saturate]",
    "test_latency.py::test_latency",
    "test_chain_more[commits_along_chain]",
    "test_commit_traffic[commits_hcal]",
    "test_commit_traffic[commits_ecal]",
    "test_cluster_path[no_dead_time]",
    "test_selector[no_dead_time]",
    "test_commit_traffic[commits_selector]",
    "test_spy_smoke",
)


def _long_first(item) -> int:
    for rank, name in enumerate(LONG_TESTS):
        if name in item.nodeid:
            return rank
    return len(LONG_TESTS)


def pytest_collection_modifyitems(config, items):
    """Refuse an xfail whose reason is not a line of the known-issues list."""
    items.sort(key=_long_first)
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

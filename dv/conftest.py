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
    "test_pi0_timing[no_dead_time_ecal]",
    "test_pi0_timing[no_dead_time_selector]",
    "test_pi0_commits[commits_ecal]",
    "test_pi0_timing[latency_ecal]",
    "test_pi0_timing[latency_selector]",
    "test_pi0_commits[commits_selector]",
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


# ----------------------------------------------------------------------------
# Skips and expected failures
# ----------------------------------------------------------------------------
# A skip or an expected failure passes only where a line of the known-issues
# list names the test by its node id or its name.
SKIP_MARKERS = ("skip", "skipif", "xfail")


def _named(item) -> bool:
    return sim.in_known_issues([item.nodeid, item.name])


def pytest_collection_modifyitems(config, items):
    """Refuse a skip or xfail marker without reason= or a known issue naming the test."""
    items[:] = _long_between_short(items)
    unknown = []
    for item in items:
        for marker in item.iter_markers():
            if marker.name not in SKIP_MARKERS:
                continue
            if not str(marker.kwargs.get("reason", "")).strip():
                unknown.append(f"{item.nodeid}: {marker.name} marker without reason=")
            elif not _named(item):
                unknown.append(f"{item.nodeid}: {marker.name} marker, no known issue "
                               f"names the test")
    if unknown:
        raise pytest.UsageError(
            f"skip and xfail markers need reason= and a line of "
            f"{sim.KNOWN_ISSUES.relative_to(sim.ROOT)} that names the test:\n  "
            + "\n  ".join(unknown))


@pytest.hookimpl(wrapper=True)
def pytest_runtest_makereport(item, call):
    """Fail a test skipped or xfailed at run time that no known issue names."""
    report = yield
    if report.skipped and not _named(item):
        kind = "xfail" if hasattr(report, "wasxfail") else "skip"
        if hasattr(report, "wasxfail"):
            del report.wasxfail
        report.outcome = "failed"
        report.longrepr = (f"{item.nodeid}: {kind} in {report.when}, and no line of "
                           f"{sim.KNOWN_ISSUES.relative_to(sim.ROOT)} names the test")
    return report


@pytest.hookimpl(wrapper=True)
def pytest_make_collect_report(collector):
    """Fail a module that skips itself at collection unless a known issue names it."""
    report = yield
    if report.skipped and not sim.in_known_issues([report.nodeid]):
        report.outcome = "failed"
        report.longrepr = (f"{report.nodeid}: skipped at collection, and no line of "
                           f"{sim.KNOWN_ISSUES.relative_to(sim.ROOT)} names it")
    return report

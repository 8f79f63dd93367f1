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


def pytest_collection_modifyitems(config, items):
    """Refuse an xfail whose reason is not a line of the known-issues list."""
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

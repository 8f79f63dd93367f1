# ============================================================================
# report.py : line, branch and functional coverage report
# ============================================================================
"""Line, branch and bin coverage of a make coverage run, per RTL unit.

    python dv/coverage/report.py --build DIR [--fcov DIR]

The points of all instances of a module add up, and the points of the bound
checkers and testbench files are left out.
"""

from __future__ import annotations

import argparse
import json
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

DV = Path(__file__).resolve().parent.parent
ROOT = DV.parent
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

import sim  # noqa: E402
from tb import fcov  # noqa: E402

EXCLUSIONS    = DV / "coverage" / "exclusions.tsv"
LINE_TARGET   = 90.0
BRANCH_TARGET = 90.0

HEADER        = "# SystemC::Coverage"

# exclusion keys of a whole unit and of a unit without branch points
WHOLE_UNIT    = (0, "")
NO_BRANCHES   = (0, "branches")

# one point: C '<key>\x02<value>\x01...' <count>
POINT = re.compile(r"^C '(?P<fields>[^']*)' (?P<count>\d+)$")


class ReportError(Exception):
    """A check that could not be made."""


# ----------------------------------------------------------------------------
# Coverage files
# ----------------------------------------------------------------------------
def coverage_files(build: Path) -> list:
    """Coverage files of the run. Fails on a run folder without one."""
    runs = build / "run"
    sources = sorted(runs.rglob("coverage-*.dat"))
    if not sources:
        raise ReportError(f"no coverage files under {runs}")

    # every simulation leaves a results file and its own coverage file
    bare = sorted(str(results.parent.relative_to(runs)) for results in runs.rglob("results.xml")
                  if not any(results.parent.glob("coverage-*.dat")))
    if bare:
        raise ReportError(f"{len(bare)} run folders hold no coverage file: " + ", ".join(bare))
    return sources


def span_lines(span: str) -> list:
    lines = []
    for item in filter(None, span.split(",")):
        first, _, last = item.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def source_name(text: str) -> str:
    path = Path(text)
    if not path.is_absolute():
        return text
    try:
        return str(path.resolve().relative_to(ROOT))
    except ValueError:
        return text


def parse_file(path: Path, points: dict) -> None:
    """Add the points of one coverage file to ``points``.

    verilator_coverage drops a line it cannot read without a word, so every
    file is read here first and any such line fails the report.
    """
    lines = path.read_text(errors="replace").splitlines()
    if not lines or not lines[0].startswith(HEADER):
        raise ReportError(f"{path} is not a Verilator coverage file")
    if len(lines) == 1:
        raise ReportError(f"{path} holds no coverage point")

    for number, text in enumerate(lines[1:], 2):
        match = POINT.match(text)
        if not match:
            raise ReportError(f"{path}:{number}: cannot parse {text[:80]!r}")
        fields = {}
        for item in match["fields"].split("\x01"):
            if not item:
                continue
            key, separator, value = item.partition("\x02")
            if not separator:
                raise ReportError(f"{path}:{number}: field without a value {item[:40]!r}")
            fields[key] = value
        missing = [key for key in ("f", "l", "t") if key not in fields]
        if missing:
            raise ReportError(f"{path}:{number}: no field {', '.join(missing)}")
        if fields["t"] not in ("line", "branch"):
            raise ReportError(f"{path}:{number}: point type {fields['t']} is not measured")
        try:
            key = (int(fields["l"]), int(fields.get("n", 0)), fields["t"], fields.get("o", ""))
            span = span_lines(fields.get("S", ""))
        except ValueError:
            raise ReportError(f"{path}:{number}: line, column or span is not a number") from None
        if fields["t"] == "line" and not span:
            raise ReportError(f"{path}:{number}: line point without a span (S field)")

        # an else arm without code has no span, and only counts as a branch
        entry = points[source_name(fields["f"])].setdefault(key, [0, span])
        entry[0] += int(match["count"])


def read_points(sources: list) -> dict:
    """Points per source file: {(line, column, type, comment): [count, lines]}."""
    points = defaultdict(dict)
    for path in sources:
        parse_file(path, points)
    print(f"read {len(sources)} coverage files")
    return points


def annotate(build: Path, sources: list) -> None:
    """Merged file and annotated sources, for finding the lines not covered."""
    if shutil.which("verilator_coverage") is None:
        raise ReportError("verilator_coverage is not on PATH")
    merged = build / "coverage.dat"
    merged.unlink(missing_ok=True)

    # the merge runs in batches to keep each command line short
    batch = 200
    partials = []
    for start in range(0, len(sources), batch):
        partial = build / f"coverage-part{start // batch}.dat"
        subprocess.run(["verilator_coverage", "--write", str(partial),
                        *map(str, sources[start:start + batch])], check=True)
        partials.append(partial)
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, partials)],
                   check=True)
    for partial in partials:
        partial.unlink()
    subprocess.run(["verilator_coverage", "--annotate", str(build / "annotate"),
                    "--annotate-min", "1", str(merged)], check=True, stdout=subprocess.DEVNULL)
    print(f"merged into {merged}, annotated sources in {build / 'annotate'}")


# ----------------------------------------------------------------------------
# Exclusions
# ----------------------------------------------------------------------------
def read_exclusions() -> tuple:
    """({file: {(line, arm): reason}}, {bin: reason}) from the exclusion file.

    A point is named by its file, its first line and optionally its arm
    (if, else, case, cond_then and so on), as in the coverage files. A unit
    row stands for a file without any point, and a branches row for a file
    that has line points but no branch point.
    """
    lines, bins = defaultdict(dict), {}
    if not EXCLUSIONS.is_file():
        raise ReportError(f"exclusion file {EXCLUSIONS} does not exist")
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        parts = text.split("\t")
        if len(parts) != 3 or not all(part.strip() for part in parts):
            raise ReportError(f"{EXCLUSIONS}:{number}: expected kind, place and reason")
        kind, place, reason = parts
        if kind == "point":
            name, line, arm = (place.split(":") + [""])[:3]
            if not line.isdigit():
                raise ReportError(f"{EXCLUSIONS}:{number}: {line!r} is not a line number")
            lines[name][(int(line), arm)] = reason
        elif kind == "unit":
            lines[place][WHOLE_UNIT] = reason
        elif kind == "branches":
            lines[place][NO_BRANCHES] = reason
        elif kind == "bin":
            if place not in fcov.BINS:
                raise ReportError(f"{EXCLUSIONS}:{number}: unknown bin {place}")
            bins[place] = reason
        else:
            raise ReportError(f"{EXCLUSIONS}:{number}: unknown kind {kind}")
    return lines, bins


# ----------------------------------------------------------------------------
# Report
# ----------------------------------------------------------------------------
def share(hit: int, total: int) -> str:
    return f"{100.0 * hit / total:6.1f}" if total else f"{'-':>6}"


def code_report(points: dict, excluded: dict) -> list:
    units = [str(path.relative_to(ROOT)) for path in sim.read_file_list(sim.TOP_LIST).sources]
    problems = []
    rows = []
    for unit in units:
        unit_points = points.get(unit)
        skipped = excluded.get(unit, {})
        if WHOLE_UNIT in skipped:
            if unit_points:
                problems.append(f"{unit}: listed as having no points, but has {len(unit_points)}")
            rows.append((unit, 0, 0, 0, 0, 1))
            continue
        if not unit_points:
            problems.append(f"{unit}: no coverage data")
            continue

        line_counts = defaultdict(int)
        branches = []
        for (line, _, kind, comment), (count, lines) in unit_points.items():
            if (line, "") in skipped or (line, comment) in skipped:
                continue
            for covered in lines:
                line_counts[covered] = max(line_counts[covered], count)
            if kind == "branch" or comment == "case":
                branches.append(count)
        for line, arm in skipped:
            if (line, arm) == NO_BRANCHES:
                continue
            counts = [value[0] for key, value in unit_points.items()
                      if key[0] == line and arm in ("", key[3])]
            if not counts or any(counts):
                problems.append(f"{unit}:{line}:{arm}: excluded point is missing or hit")
        line_hit = sum(1 for count in line_counts.values() if count)
        branch_hit = sum(1 for count in branches if count)

        # A measure with nothing to count fails unless the exclusions say why
        if not line_counts and not branches:
            problems.append(f"{unit}: every point is excluded, list the unit as a whole")
        elif not line_counts:
            problems.append(f"{unit}: 0 lines counted against {len(branches)} branches")
        if NO_BRANCHES in skipped:
            if branches:
                problems.append(f"{unit}: listed as having no branch, but has {len(branches)}")
        elif line_counts and not branches:
            problems.append(f"{unit}: 0 branches counted, list the unit as having none "
                            f"with its reason")
        rows.append((unit, line_hit, len(line_counts), branch_hit, len(branches), len(skipped)))

    print()
    print(f"{'Unit':34} {'Lines':>13} {'%':>6} {'Branches':>13} {'%':>6} {'Excl':>5}")
    for unit, line_hit, lines, branch_hit, branches, skipped in rows:
        if not lines and not branches:
            print(f"{unit:34} {'no points':>13} {'':6} {'':13} {'':6} {skipped:5}")
            continue
        below = ((lines and 100.0 * line_hit < LINE_TARGET * lines)
                 or (branches and 100.0 * branch_hit < BRANCH_TARGET * branches))
        mark = "  below" if below else ""
        print(f"{unit:34} {line_hit:6}/{lines:<6} {share(line_hit, lines)} "
              f"{branch_hit:6}/{branches:<6} {share(branch_hit, branches)} {skipped:5}{mark}")
        if below:
            problems.append(f"{unit}: lines {share(line_hit, lines).strip()} %, branches "
                            f"{share(branch_hit, branches).strip()} %, target "
                            f"{LINE_TARGET:.0f} % of each")
    total_lines = sum(row[2] for row in rows)
    total_branches = sum(row[4] for row in rows)
    print(f"{'Total':34} {sum(row[1] for row in rows):6}/{total_lines:<6} "
          f"{share(sum(row[1] for row in rows), total_lines)} "
          f"{sum(row[3] for row in rows):6}/{total_branches:<6} "
          f"{share(sum(row[3] for row in rows), total_branches)} "
          f"{sum(row[5] for row in rows):5}")
    if not total_lines or not total_branches:
        problems.append(f"{total_lines} lines and {total_branches} branches counted in all")
    others = sorted(name for name in points if name not in units)
    print(f"not counted (checkers and testbench): {len(others)} files")

    stale = [f"{name}: exclusions for a file that is not a unit" for name in excluded
             if name not in units]
    return problems + stale


def bin_report(folder: Path, waived: dict) -> list:
    files = sorted(folder.glob("*.json"))
    if not files:
        return [f"no functional coverage files in {folder}"]
    try:
        counts = fcov.load(folder)
    except (OSError, ValueError) as error:
        return [f"functional coverage: {error}"]
    problems = []
    print()
    print(f"functional coverage from {len(files)} simulations")
    print(f"{'Bin':28} {'Simulations':>11}  Reason if unhit")
    for name in fcov.BINS:
        count = counts[name]
        reason = waived.get(name, "")
        print(f"{name:28} {count:11}  {reason}")
        if not count and not reason:
            problems.append(f"bin {name} is unhit and has no reason")
        if count and reason:
            problems.append(f"bin {name} is hit but listed as unhit")
    hit = sum(1 for count in counts.values() if count)
    print(f"bins hit: {hit} of {len(fcov.BINS)}, unhit with a reason: {len(waived)}")
    return problems


def main() -> int:
    parser = argparse.ArgumentParser(description="Report line, branch and bin coverage.")
    parser.add_argument("--build", required=True, help="coverage build folder")
    parser.add_argument("--fcov", help="folder of functional coverage files")
    arguments = parser.parse_args()
    build = Path(arguments.build).resolve()

    try:
        excluded, waived = read_exclusions()
        sources = coverage_files(build)
        points = read_points(sources)
        annotate(build, sources)
    except (ReportError, OSError, subprocess.CalledProcessError) as error:
        print(f"error: {error}", file=sys.stderr)
        return 1
    print(f"exclusions: {sum(len(points) for points in excluded.values())} points, "
          f"{len(waived)} bins")
    problems = code_report(points, excluded)
    problems += bin_report(Path(arguments.fcov or build / "fcov"), waived)
    for problem in problems:
        print(f"error: {problem}", file=sys.stderr)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())

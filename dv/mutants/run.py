#!/usr/bin/env python3
# ============================================================================
# run.py : mutant builds and catching-test runs
# ============================================================================
"""Kill every mutant of the table with its own test."""

from __future__ import annotations

import argparse
import os
import resource
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

DV = Path(__file__).resolve().parents[1]
ROOT = DV.parent
sys.path.insert(0, str(DV))

import sim  # noqa: E402

TABLE       = DV / "mutants" / "mutants.tsv"
TIME_LIMIT  = 600
MAX_WAIVED  = 2
# Mutant models are run once, so their C++ is compiled without optimization.
MAKE_FAST   = "OPT_FAST=-O0 OPT_GLOBAL=-O0 OPT_SLOW=-O0"
BUILD_JOBS  = 2

# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]


def read_table() -> list:
    rows = []
    for text in TABLE.read_text().splitlines():
        if not text or text.startswith("#"):
            continue
        values = text.split("\t")
        if len(values) != len(FIELDS):
            raise ValueError(f"{TABLE}: row '{values[0]}' has {len(values)} fields")
        rows.append(dict(zip(FIELDS, values)))
    return rows


def waiver(row: dict):
    return row["test"][len("waived:"):].strip() if row["test"].startswith("waived:") else None


def find_line(lines: list, row: dict):
    """Index of the row's line, found by its text nearest to its recorded number."""
    matches = [index for index, text in enumerate(lines)
               if text.split("//")[0].strip() == row["old"]]
    if not matches:
        return None
    return min(matches, key=lambda index: abs(index + 1 - int(row["line"])))


# ----------------------------------------------------------------------------
# One mutant
# ----------------------------------------------------------------------------
def model_of(row: dict) -> tuple:
    """(toplevel, file list, checkers) of the model that the row's test runs on."""
    parts = Path(row["test"].split("::")[0]).parts
    if parts[:2] == ("dv", "unit"):
        file_list = Path("dv") / "unit" / parts[2] / "sim.f"
        return sim.read_file_list(ROOT / file_list).toplevel, file_list, []

    # Only the mutated module's own checker is bound, which saves build time and
    # can only make a kill harder.
    module = Path(row["file"]).stem
    checkers = [Path("dv") / "sva" / f"{module}_checker.sv"]
    if module.startswith("epc_cfg"):
        checkers = [Path("dv") / "sva" / "epc_apb_checker.sv"]
    checkers = [path for path in checkers if (ROOT / path).is_file()]
    return sim.TOP, Path("rtl") / "epc_top.f", checkers


def prepare(row: dict, folder: Path):
    """Copy the sources into ``folder`` and apply the mutant. False if its line is gone."""
    if folder.exists():
        shutil.rmtree(folder)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    shutil.copytree(ROOT / "dv" / "sva", folder / "dv" / "sva")
    shutil.copytree(ROOT / "dv" / "unit", folder / "dv" / "unit",
                    ignore=shutil.ignore_patterns("*.py", "__pycache__"))

    target = folder / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = find_line(lines, row)
    if index is None:
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return True


def run_test(row: dict, build_dir: Path) -> tuple:
    """(pytest exit code or None on time-out, seconds) of the row's test."""
    environment = {**os.environ, "EPC_BUILD": str(build_dir)}
    node = str(Path(row["test"].split("::")[0]).relative_to("dv")) + "::" + \
        row["test"].split("::", 1)[1]
    start = time.monotonic()
    try:
        result = subprocess.run([sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider",
                                 "-p", "no:xdist", node],
                                cwd=DV, env=environment, capture_output=True, text=True,
                                timeout=TIME_LIMIT)
    except subprocess.TimeoutExpired:
        return None, time.monotonic() - start
    (build_dir / "pytest.log").write_text(result.stdout + result.stderr)
    return result.returncode, time.monotonic() - start


def mutant(row: dict, build: Path) -> dict:
    folder = build / "mutants" / row["id"]
    result = {"row": row, "status": "", "seconds": 0.0}
    start = time.monotonic()

    if not prepare(row, folder):
        result["status"] = "line gone"
        return result

    toplevel, file_list, checkers = model_of(row)
    try:
        sim.build(toplevel, folder / file_list, extra=[folder / path for path in checkers],
                  build_dir=folder / "sim" / toplevel, jobs=BUILD_JOBS, base=folder,
                  make_overrides=MAKE_FAST)
    except (OSError, ValueError, RuntimeError):
        result["status"] = "no build"
        result["seconds"] = time.monotonic() - start
        return result

    code, _ = run_test(row, folder)
    result["seconds"] = time.monotonic() - start
    if code is None:
        result["status"] = "time-out"
    elif code == 0:
        result["status"] = "survived"
    elif code == 1:
        result["status"] = "killed"
    else:
        result["status"] = f"test error {code}"
    return result


# ----------------------------------------------------------------------------
# Baseline
# ----------------------------------------------------------------------------
def baseline(rows: list, build: Path) -> dict:
    """Pytest exit code of every catching test on the unmutated design."""
    tests = sorted({row["test"] for row in rows if not waiver(row)})
    nodes = [str(Path(test.split("::")[0]).relative_to("dv")) + "::" + test.split("::", 1)[1]
             for test in tests]
    environment = {**os.environ, "EPC_BUILD": str(build)}
    codes = {}
    for test, node in zip(tests, nodes):
        result = subprocess.run([sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider",
                                 "-p", "no:xdist", node],
                                cwd=DV, env=environment, capture_output=True, text=True)
        codes[test] = result.returncode
    return codes


def ensure_models(rows: list, jobs: int) -> None:
    """Build the regular models that the baseline needs, unless they exist."""
    for row in rows:
        if waiver(row):
            continue
        toplevel, file_list, _ = model_of(row)
        if (sim.model_dir(toplevel) / "model.json").is_file():
            continue
        if toplevel == sim.TOP:
            sim.build_top(jobs)
        else:
            sim.build_unit(file_list.parent.name, jobs)


# ----------------------------------------------------------------------------
# Command line
# ----------------------------------------------------------------------------
def main() -> int:
    parser = argparse.ArgumentParser(description="Run the mutants of the table.")
    parser.add_argument("--build", default=str(ROOT / "build"), help="build folder")
    parser.add_argument("--jobs", type=int, default=os.cpu_count(), help="processes in all")
    parser.add_argument("ids", nargs="*", help="mutant ids, default all")
    arguments = parser.parse_args()
    build = Path(arguments.build).resolve()
    os.environ["EPC_BUILD"] = str(build)

    rows = read_table()
    if arguments.ids:
        rows = [row for row in rows if row["id"] in arguments.ids]
    waived = [row for row in rows if waiver(row)]
    active = [row for row in rows if not waiver(row)]

    start = time.monotonic()
    ensure_models(active, arguments.jobs)
    workers = max(1, arguments.jobs // BUILD_JOBS)
    with ThreadPoolExecutor(max_workers=workers) as pool:
        pending = pool.submit(baseline, active, build)
        results = list(pool.map(lambda row: mutant(row, build), active))
        clean = pending.result()

    failed = False
    print(f"{'id':4} {'unit':9} {'kind':8} {'status':14} {'time':>6}  test")
    for result in results:
        row = result["row"]
        status = result["status"]
        if clean[row["test"]] != 0:
            status = "test fails"
        if status not in ("killed", "line gone"):
            failed = True
        print(f"{row['id']:4} {row['unit']:9} {row['kind']:8} {status:14} "
              f"{result['seconds']:5.0f}s  {row['test']}")
    for row in waived:
        print(f"{row['id']:4} {row['unit']:9} {row['kind']:8} {'waived':14} {'':>6}  "
              f"{waiver(row)}")
    if len(waived) > MAX_WAIVED:
        print(f"error: {len(waived)} mutants waived, at most {MAX_WAIVED} may be")
        failed = True
    gone = [result["row"]["id"] for result in results if result["status"] == "line gone"]
    if gone:
        print(f"note: the lines of {' '.join(gone)} are gone, so their rows leave the table")
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"{len(results) + len(waived)} mutants in {time.monotonic() - start:.0f} s, "
          f"{usage.ru_utime + usage.ru_stime:.0f} s of processor time")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

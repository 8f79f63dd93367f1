#!/usr/bin/env python3
# ============================================================================
# run.py : mutant builds and catching-test runs
# ============================================================================
"""Kill every mutant of the table with its own test.

The rows that run on one model share one copy of the sources, in which each
row's line is rewritten so that a run-time plusarg picks the mutant
(``+EPC_MUTANT=<row number>``, none picks the design as it is). The copy lives
in the build folder only. Each model is built once and every catching test runs
once on it without a mutant, as the baseline, and once per row.
"""

from __future__ import annotations

import argparse
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

DV = Path(__file__).resolve().parents[1]
ROOT = DV.parent
sys.path.insert(0, str(DV))

import sim  # noqa: E402

TABLE          = DV / "mutants" / "mutants.tsv"
PROOFS         = DV / "mutants" / "equiv"
# Rows that are neither killed nor proved equivalent. A row proved equivalent
# by its eqy proof is settled by that proof and is not counted here.
MAX_WAIVED     = 2
SELECT         = "epc_mutant_sel"
PLUSARG        = "EPC_MUTANT"
# A mutant run may take TIME_FACTOR times its baseline, and never less than
# MIN_LIMIT, before it is stopped as a time-out.
TIME_FACTOR    = 4
MIN_LIMIT      = 120
BASELINE_LIMIT = 1800
PROOF_LIMIT    = 1800
# Partitions of one proof run side by side on this many processes.
PROOF_JOBS     = 2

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


def label(row: dict, prefix: str):
    return row["test"][len(prefix):].strip() if row["test"].startswith(prefix) else None


def waiver(row: dict):
    """Reason of a row that no test kills and no proof settles."""
    return label(row, "waived:")


def equivalence(row: dict):
    """Reason of a row that its eqy proof settles as equivalent."""
    return label(row, "equivalent:")


def number(row: dict) -> int:
    return int(row["id"].lstrip("m"))


def normalised(text: str) -> str:
    return " ".join(text.split())


def find_line(lines: list, row: dict):
    """Index of the row's line, found by its text nearest to its recorded number.

    Runs of white space count as one space, so that a reformatted line is
    still found.
    """
    old = normalised(row["old"])
    matches = [index for index, text in enumerate(lines)
               if normalised(text.split("//")[0]) == old]
    if not matches:
        return None
    return min(matches, key=lambda index: abs(index + 1 - int(row["line"])))


def restore_spacing(lines: list, index: int, row: dict) -> None:
    """Give the found line the row's own spacing, which the edits are measured on."""
    if row["old"] not in lines[index]:
        text = lines[index]
        lines[index] = text[:len(text) - len(text.lstrip())] + row["old"]


# ----------------------------------------------------------------------------
# Schemata
# ----------------------------------------------------------------------------
OPEN  = "([{"
CLOSE = ")]}"


def edit_span(old: str, new: str) -> tuple:
    """(start, end in old, end in new) of the part where the two texts differ."""
    start = 0
    while start < min(len(old), len(new)) and old[start] == new[start]:
        start += 1
    tail = 0
    while (tail < min(len(old), len(new)) - start
           and old[len(old) - 1 - tail] == new[len(new) - 1 - tail]):
        tail += 1
    return start, len(old) - tail, len(new) - tail


def paren_pairs(code: str) -> list:
    """(open, close) index pairs of the round brackets of ``code``."""
    pairs, stack = [], []
    for position, char in enumerate(code):
        if char == "(":
            stack.append(position)
        elif char == ")" and stack:
            pairs.append((stack.pop(), position))
    return pairs


def top_level_comma(text: str) -> bool:
    depth = 0
    for char in text:
        if char in OPEN:
            depth += 1
        elif char in CLOSE:
            depth -= 1
        elif char == "," and depth == 0:
            return True
    return False


def assignment_end(code: str):
    """Index just past the first assignment operator outside brackets, or None."""
    depth = 0
    position = 0
    while position < len(code):
        char = code[position]
        if char in OPEN:
            depth += 1
        elif char in CLOSE:
            depth -= 1
        elif depth == 0 and char == "<" and code[position + 1:position + 2] == "=":
            return position + 2
        elif depth == 0 and char == "=":
            if code[position + 1:position + 2] == "=":
                position += 2
                continue
            if position == 0 or code[position - 1] not in "=!<>":
                return position + 1
        position += 1
    return None


def statement_end(lines: list, index: int, start: int):
    """(line index, column) of the ';' that ends the statement, or None."""
    depth = 0
    column = start
    for line_index in range(index, min(index + 20, len(lines))):
        code = lines[line_index].split("//")[0]
        for position in range(column, len(code)):
            char = code[position]
            if char in OPEN:
                depth += 1
            elif char in CLOSE:
                depth -= 1
            elif char == ";" and depth == 0:
                return line_index, position
        column = 0
    return None


def schema(lines: list, index: int, row: dict):
    """(first, last, text) that replaces lines first..last, or None.

    The fault is written as ``SEL ? (new) : (old)`` around the smallest
    bracketed expression that holds the change, or else around the right-hand
    side of the line's assignment.
    """
    old, new = row["old"], row["new"]
    select = f"({SELECT} == {number(row)})"

    # A generate condition must be constant, so such a row is built alone.
    genvars = set(re.findall(r"\bgenvar\s+(\w+)", "\n".join(lines)))
    condition = re.match(r"(end\s+else\s+|else\s+)?(if|case)\s*\(", old)
    if condition and genvars & set(re.findall(r"\w+", old)):
        return None
    start, old_end, new_end = edit_span(old, new)
    delta = len(new) - len(old)

    enclosing = [(first, last) for first, last in paren_pairs(old)
                 if first < start and last >= old_end]
    for first, last in sorted(enclosing, key=lambda pair: pair[1] - pair[0]):
        inner_old = old[first + 1:last]
        inner_new = new[first + 1:last + delta]
        if top_level_comma(inner_old) or old[:first].rstrip().endswith(("@", "#")):
            continue
        text = (old[:first + 1] + f"{select} ? ({inner_new}) : ({inner_old})"
                + old[last:])
        return index, index, text

    equals = assignment_end(old)
    if equals is None or equals > start:
        return None
    line = lines[index].split("//")[0].rstrip()
    column = line.find(old) + equals
    end = statement_end(lines, index, column)
    if end is None:
        return None
    last_index, semicolon = end
    if last_index == index:
        semicolon -= line.find(old)
        if semicolon < old_end:
            return None
        rest_old, tail = old[equals:semicolon], old[semicolon:]
        rest_new = new[equals:semicolon + delta]
        return index, index, f"{old[:equals]} {select} ? ({rest_new}) : ({rest_old}){tail}"
    following = "\n".join(lines[position].rstrip("\n") for position in
                          range(index + 1, last_index))
    closing = lines[last_index].split("//")[0].rstrip()
    between = ("\n" + following if following else "") + "\n" + closing[:semicolon]
    rest_old = old[equals:] + between
    rest_new = new[equals:] + between
    return index, last_index, (f"{old[:equals]} {select} ? ({rest_new}) : ({rest_old})"
                               + closing[semicolon:])


def header_end(lines: list):
    """Index of the line that ends the first module header, or None."""
    inside = False
    depth = 0
    for index, line in enumerate(lines):
        code = line.split("//")[0]
        if not inside:
            if not re.match(r"\s*module\b", code):
                continue
            inside = True
        for char in code:
            if char == "(":
                depth += 1
            elif char == ")":
                depth -= 1
            elif char == ";" and depth == 0:
                return index
    return None


SELECT_DECLARATION = f"""
  integer {SELECT};
  initial begin
    if (!$value$plusargs("{PLUSARG}=%d", {SELECT})) {SELECT} = 0;
  end
"""


def write_schemata(folder: Path, rows: list) -> tuple:
    """Rewrite the rows' lines in the copy in ``folder``.

    Returns (rows written, rows whose line is gone, rows needing a build of their own).
    """
    written, gone, alone = [], [], []
    for name in sorted({row["file"] for row in rows}):
        target = folder / name
        lines = target.read_text().splitlines()
        edits = []
        for row in [row for row in rows if row["file"] == name]:
            index = find_line(lines, row)
            if index is None:
                gone.append(row)
                continue
            restore_spacing(lines, index, row)
            edit = schema(lines, index, row)
            if edit is None or any(first <= edit[1] and edit[0] <= last
                                   for first, last, _ in edits):
                alone.append(row)
                continue
            edits.append(edit)
            written.append(row)
        for first, last, text in sorted(edits, reverse=True):
            indent = lines[first][:len(lines[first]) - len(lines[first].lstrip())]
            lines[first:last + 1] = [indent + text]
        if edits:
            header = header_end(lines)
            if header is None:
                raise ValueError(f"{name}: no module header")
            lines[header + 1:header + 1] = SELECT_DECLARATION.splitlines()
        target.write_text("\n".join(lines) + "\n")
    return written, gone, alone


def apply_plain(folder: Path, row: dict) -> bool:
    """Write the row's new text in place of its line. False if the line is gone."""
    target = folder / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = find_line(lines, row)
    if index is None:
        return False
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    return True


# ----------------------------------------------------------------------------
# Models
# ----------------------------------------------------------------------------
def model_of(row: dict) -> tuple:
    """(toplevel, file list, checkers) of the model that the row's test runs on."""
    parts = Path(row["test"].split("::")[0]).parts
    if parts[:2] == ("dv", "unit"):
        file_list = Path("dv") / "unit" / parts[2] / "sim.f"
        return sim.read_file_list(ROOT / file_list).toplevel, file_list, ()
    checkers = tuple(path.relative_to(ROOT) for path in sorted((DV / "sva").glob("*.sv")))
    return sim.TOP, Path("rtl") / "epc_top.f", checkers


def copy_sources(folder: Path) -> None:
    if folder.exists():
        shutil.rmtree(folder)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    shutil.copytree(ROOT / "dv" / "sva", folder / "dv" / "sva")
    shutil.copytree(ROOT / "dv" / "unit", folder / "dv" / "unit",
                    ignore=shutil.ignore_patterns("*.py", "__pycache__"))


def build_model(folder: Path, model: tuple, jobs: int) -> Path:
    toplevel, file_list, checkers = model
    return sim.build(toplevel, folder / file_list, extra=[folder / path for path in checkers],
                     build_dir=folder / "sim" / toplevel, jobs=jobs, base=folder)


# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
def node_of(test: str) -> str:
    path, name = test.split("::", 1)
    return str(Path(path).relative_to("dv")) + "::" + name


def run_test(test: str, model_folder: Path, toplevel: str, run_folder: Path,
             plusargs: str, limit) -> tuple:
    """(pytest exit code or None on time-out, seconds) of one catching-test run.

    ``limit`` is called while the test runs and returns its time limit, which
    tightens once the baseline of the test is known.
    """
    if run_folder.exists():
        shutil.rmtree(run_folder)
    (run_folder / "sim").mkdir(parents=True)
    (run_folder / "sim" / toplevel).symlink_to(model_folder)
    environment = {**os.environ, "EPC_BUILD": str(run_folder), "EPC_PLUSARGS": plusargs}
    command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", "-p", "no:xdist",
               node_of(test)]
    start = time.monotonic()
    with open(run_folder / "pytest.log", "w") as log:
        process = subprocess.Popen(command, cwd=DV, env=environment, stdout=log,
                                   stderr=subprocess.STDOUT, start_new_session=True)
        while True:
            try:
                code = process.wait(timeout=2)
                return code, time.monotonic() - start
            except subprocess.TimeoutExpired:
                if time.monotonic() - start > limit():
                    os.killpg(process.pid, signal.SIGKILL)
                    process.wait()
                    return None, time.monotonic() - start


class Group:
    """The rows that share one model, with its build and baseline runs.

    A row that cannot be written as a schema gets a group of its own, whose
    model holds the fault itself. Its baseline is run on its parent's model.
    """

    def __init__(self, name: str, model: tuple, rows: list, build: Path, parent=None):
        self.name = name
        self.model = model
        self.rows = rows
        self.folder = build / "mutants" / name
        self.parent = parent
        self.tests = set()
        self.baseline = {}
        self.baseline_done = {}
        self.ready = threading.Event()
        self.error = ""

    def model_folder(self) -> Path:
        return self.folder / "sim" / self.model[0]


def status_of(code) -> str:
    if code is None:
        return "time-out"
    return {0: "survived", 1: "killed"}.get(code, f"test error {code}")


# ----------------------------------------------------------------------------
# Proofs of the equivalent rows
# ----------------------------------------------------------------------------
def prove(row: dict, build: Path, jobs: int = 1) -> tuple:
    """(status, seconds) of the equivalence proof that an equivalent row must carry.

    The proof script reads the design from gold/rtl and the mutant from
    gate/rtl, both relative to the folder that eqy runs in. eqy proves up to
    ``jobs`` partitions at once.
    """
    script = PROOFS / f"{row['id']}.eqy"
    if not script.is_file():
        return "no proof", 0.0
    folder = build / "mutants" / "equiv" / row["id"]
    if folder.exists():
        shutil.rmtree(folder)
    shutil.copytree(ROOT / "rtl", folder / "gold" / "rtl")
    shutil.copytree(ROOT / "rtl", folder / "gate" / "rtl")
    if not apply_plain(folder / "gate", row):
        return "line gone", 0.0
    shutil.copy(script, folder / script.name)
    start = time.monotonic()
    try:
        result = subprocess.run(["eqy", "-j", str(jobs), "-f", script.name], cwd=folder,
                                env={**os.environ, "TMPDIR": "/tmp"}, capture_output=True,
                                text=True, timeout=PROOF_LIMIT)
    except subprocess.TimeoutExpired:
        return "proof time-out", time.monotonic() - start
    except FileNotFoundError:
        return "no eqy", 0.0
    (folder / "eqy.log").write_text(result.stdout + result.stderr)
    seconds = time.monotonic() - start
    if result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout:
        return "proved", seconds
    return "not proved", seconds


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
    jobs = max(1, arguments.jobs)

    rows = read_table()
    if arguments.ids:
        rows = [row for row in rows if row["id"] in arguments.ids]
    waived = [row for row in rows if waiver(row)]
    equivalent = [row for row in rows if equivalence(row)]
    active = [row for row in rows if not waiver(row) and not equivalence(row)]
    start = time.monotonic()

    # one schemata copy per model
    models = {}
    for row in active:
        models.setdefault(model_of(row), []).append(row)
    parents, solos = [], []
    results = {}
    for model, members in models.items():
        parent = Group(model[0], model, members, build)
        parent.tests = {row["test"] for row in members}
        copy_sources(parent.folder)
        written, gone, alone = write_schemata(parent.folder, members)
        parent.rows = written
        for row in gone:
            results[row["id"]] = {"row": row, "status": "line gone", "seconds": 0.0}
        for row in alone:
            solo = Group(row["id"], model, [row], build, parent)
            copy_sources(solo.folder)
            if apply_plain(solo.folder, row):
                solos.append(solo)
            else:
                results[row["id"]] = {"row": row, "status": "line gone", "seconds": 0.0}
        parent.tests = {row["test"] for row in parent.rows}
        parent.tests |= {solo.rows[0]["test"] for solo in solos if solo.parent is parent}
        parents.append(parent)
    parents = [parent for parent in parents if parent.tests]
    for parent in parents:
        parent.baseline_done = {test: threading.Event() for test in parent.tests}

    # The largest model starts first with most of the compile jobs, and the
    # runs of the small models fill the other processes while it builds.
    groups = sorted(parents, key=lambda group: group.model[0] != sim.TOP) + solos
    runs = threading.Semaphore(jobs)

    # Every build error is kept and the group always reaches ready, because
    # the runs of a group wait for it and would otherwise never end.
    def build_group(group: Group, build_jobs: int) -> None:
        try:
            build_model(group.folder, group.model, build_jobs)
        except (Exception, SystemExit) as error:
            group.error = (str(error).splitlines() or [type(error).__name__])[0]
        finally:
            group.ready.set()

    def baseline(group: Group, test: str) -> None:
        group.ready.wait()
        if group.error:
            group.baseline[test] = (None, 0.0)
        else:
            with runs:
                group.baseline[test] = run_test(
                    test, group.model_folder(), group.model[0],
                    group.folder / "run" / "baseline" / re.sub(r"\W+", "_", test), "",
                    lambda: BASELINE_LIMIT)
        group.baseline_done[test].set()

    # A row starts without waiting for its baseline, whose time sets the
    # row's limit once it is known.
    def mutant(group: Group, row: dict) -> dict:
        parent = group.parent or group
        group.ready.wait()
        result = {"row": row, "status": "no build", "seconds": 0.0}
        if group.error:
            return result

        def limit() -> float:
            if not parent.baseline_done[row["test"]].is_set():
                return BASELINE_LIMIT
            return max(MIN_LIMIT, TIME_FACTOR * parent.baseline[row["test"]][1])

        plusargs = "" if group.parent else f"+{PLUSARG}={number(row)}"
        with runs:
            code, seconds = run_test(row["test"], group.model_folder(), group.model[0],
                                     build / "mutants" / "run" / row["id"], plusargs, limit)
        parent.baseline_done[row["test"]].wait()
        if parent.baseline[row["test"]][0] != 0:
            result["status"] = "test fails"
            return result
        if code is not None and seconds > limit():
            code = None
        result["status"] = status_of(code)
        result["seconds"] = seconds
        return result

    tasks = len(groups) + sum(len(group.tests) + len(group.rows) for group in groups) + len(equivalent)
    with ThreadPoolExecutor(max_workers=tasks) as pool:
        for position, group in enumerate(groups):
            build_jobs = jobs if position == 0 else max(1, jobs // 4)
            pool.submit(build_group, group, build_jobs)
        for group in parents:
            for test in sorted(group.tests):
                pool.submit(baseline, group, test)
        futures = [pool.submit(mutant, group, row) for group in groups for row in group.rows]

        # A proof takes one run slot per eqy process. The slots are taken
        # under a lock, so that two proofs never hold half of what each needs.
        proof_jobs = min(PROOF_JOBS, jobs)
        taking = threading.Lock()

        def prove_in_turn(row: dict) -> tuple:
            with taking:
                for _ in range(proof_jobs):
                    runs.acquire()
            try:
                return prove(row, build, proof_jobs)
            finally:
                for _ in range(proof_jobs):
                    runs.release()

        proofs = [pool.submit(prove_in_turn, row) for row in equivalent]
        for future in futures:
            result = future.result()
            results[result["row"]["id"]] = result
        proved = [future.result() for future in proofs]

    failed = False
    print(f"{'id':4} {'unit':10} {'kind':8} {'status':14} {'time':>6}  test")
    for row in active:
        result = results[row["id"]]
        status = result["status"]
        if status != "killed":
            failed = True
        print(f"{row['id']:4} {row['unit']:10} {row['kind']:8} {status:14} "
              f"{result['seconds']:5.0f}s  {row['test']}")
    for row, (status, seconds) in zip(equivalent, proved):
        if status != "proved":
            failed = True
        print(f"{row['id']:4} {row['unit']:10} {row['kind']:8} {status:14} "
              f"{seconds:5.0f}s  equivalent: {equivalence(row)}")
    for row in waived:
        print(f"{row['id']:4} {row['unit']:10} {row['kind']:8} {'waived':14} "
              f"{0:5.0f}s  {waiver(row)}")
    if len(waived) > MAX_WAIVED:
        print(f"error: {len(waived)} mutants waived, neither killed nor proved equivalent, "
              f"where at most {MAX_WAIVED} may be")
        failed = True
    for group in groups:
        if group.error:
            print(f"error: model {group.name}: {group.error}")
        for test, (code, _) in sorted(group.baseline.items()):
            if code != 0:
                print(f"error: {test} fails on the {group.name} model without a mutant "
                      f"({status_of(code)})")
    # A row whose line is gone fails the run until it leaves the table
    gone = [row["id"] for row in active if results[row["id"]]["status"] == "line gone"]
    gone += [row["id"] for row, (status, _) in zip(equivalent, proved) if status == "line gone"]
    if gone:
        print(f"error: the lines of {' '.join(gone)} are gone from the RTL, "
              f"so their rows must leave the table")
    killed = sum(1 for row in active if results[row["id"]]["status"] == "killed")
    proven = sum(1 for status, _ in proved if status == "proved")
    print(f"{killed} of {len(active)} active rows killed, {proven} of {len(equivalent)} "
          f"equivalent rows proved, {len(waived)} waived (at most {MAX_WAIVED})")
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"{len(rows)} mutants in {time.monotonic() - start:.0f} s, "
          f"{usage.ru_utime + usage.ru_stime:.0f} s of processor time on {jobs} processes")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

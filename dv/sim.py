# ============================================================================
# sim.py : Verilator model builds and cocotb runs
# ============================================================================
"""Build Verilator models and run cocotb test modules against them.

Models are built once by ``make models`` before pytest starts, so parallel
pytest workers only run simulations. Every pytest function that runs a cocotb
module calls :func:`run`, which fails when the model has not been built.

    python dv/sim.py [--build DIR] [--jobs N] [--coverage] top [chain] [UNIT ...]

builds ``epc_top`` with every checker in dv/sva/, and each named unit from
dv/unit/<unit>/sim.f, whose ``--top-module`` line names its top level.
``chain`` builds the chain wrapper of dv/chain/sim.f with every checker.
``--coverage`` adds Verilator line coverage, and every run of such a model
writes its own coverage file into its run folder.
"""

from __future__ import annotations

import argparse
import json
import os
import re
import sys
import uuid
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ProcessPoolExecutor
from pathlib import Path

DV           = Path(__file__).resolve().parent
ROOT         = DV.parent
TOP          = "epc_top"
TOP_LIST     = ROOT / "rtl" / "epc_top.f"
WAIVERS      = [ROOT / "rtl" / "lint" / "waivers.vlt", ROOT / "rtl" / "lint" / "checkers.vlt"]
KNOWN_ISSUES = ROOT / "doc" / "known_issues.rst"
SEED         = 1

if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

# ----------------------------------------------------------------------------
# Simulator options
# ----------------------------------------------------------------------------
# Warnings do not stop a model build because make lint already fails on them.
# gcc 12 vectorizes the copy of a wide signal that sits 8 bytes off a 16-byte
# boundary with an aligned store, and the model crashes at its first
# evaluation, so loop vectorization is switched off.
BUILD_ARGS = [
    "--assert",
    "--x-initial", "unique",
    "--x-assign", "unique",
    "-Wno-fatal",
    "-CFLAGS", "-fno-tree-vectorize",
]
# Verilator's make takes these as command-line overrides. Run-once code keeps
# the default -O0. The model code is built at -O1, which takes half the
# compile time of -O2 and runs the longest simulations at most 7 % slower.
MAKE_OVERRIDES = "OPT_FAST=-O1 OPT_GLOBAL=-O2"
TIMESCALE      = ("1ns", "1ps")
RUN_PLUSARGS   = ["+verilator+rand+reset+2"]
# Line coverage holds the branch points too. Toggle and expression coverage
# are left out because they triple the build time and are not measured.
COVERAGE_ARGS  = ["--coverage-line"]


def build_root() -> Path:
    """Build folder, from EPC_BUILD or build/ in the repository."""
    return Path(os.environ.get("EPC_BUILD", ROOT / "build")).resolve()


def model_dir(toplevel: str, build_dir=None) -> Path:
    """Folder of the Verilator model of ``toplevel``."""
    return Path(build_dir).resolve() if build_dir else build_root() / "sim" / toplevel


# ----------------------------------------------------------------------------
# File lists
# ----------------------------------------------------------------------------
class FileList:
    """Sources, include folders, defines and top module of a .f file."""

    def __init__(self):
        self.sources = []
        self.includes = []
        self.defines = {}
        self.toplevel = None

    def read(self, path: Path, base: Path = ROOT) -> "FileList":
        path = Path(path)
        tokens = []
        for line in path.read_text().splitlines():
            line = line.split("//")[0].split("#")[0].strip()
            tokens.extend(line.split())

        position = 0
        while position < len(tokens):
            token = tokens[position]
            position += 1
            if token.startswith("+incdir+"):
                self.includes += [base / item for item in token[8:].split("+") if item]
            elif token.startswith("+define+"):
                for item in token[8:].split("+"):
                    name, _, value = item.partition("=")
                    self.defines[name] = value or 1
            elif token in ("-f", "-F", "--top-module", "--top"):
                if position >= len(tokens):
                    raise ValueError(f"{path}: {token} without an argument")
                argument = tokens[position]
                position += 1
                if token == "-f":
                    self.read(base / argument, base)
                elif token == "-F":
                    nested = (path.parent / argument).resolve()
                    self.read(nested, nested.parent)
                else:
                    self.toplevel = argument
            elif token.startswith("-") or token.startswith("+"):
                raise ValueError(f"{path}: option {token} is not supported in a file list")
            else:
                source = base / token
                if not source.is_file():
                    raise FileNotFoundError(f"{path}: {source} does not exist")
                self.sources.append(source)
        return self


def read_file_list(path, base: Path = ROOT) -> FileList:
    """Parse a Verilator-style .f file. Relative paths of -f are taken from ``base``."""
    return FileList().read(Path(path), base)


# ----------------------------------------------------------------------------
# Build
# ----------------------------------------------------------------------------
def build(toplevel: str, file_list=None, extra=(), defines=None, build_dir=None,
          jobs: int | None = None, base: Path = ROOT,
          make_overrides: str = MAKE_OVERRIDES, build_args=(), coverage: bool = False,
          simulator: str = "verilator") -> Path:
    """Build the model of ``toplevel`` and return its folder.

    Sources come from ``file_list`` (a .f file, its paths taken from ``base``)
    followed by ``extra`` files (checkers, wrappers). The build log is written
    to build.log in the folder. An Icarus model gets none of the Verilator
    waivers and options.
    """
    from cocotb_tools import runner as cocotb_runner

    verilator = simulator == "verilator"
    files = read_file_list(file_list, base) if file_list else FileList()
    sources = [*(WAIVERS if verilator else []), *files.sources,
               *(Path(item).resolve() for item in extra)]
    all_defines = {**files.defines, **(defines or {})}
    folder = model_dir(toplevel, build_dir)
    folder.mkdir(parents=True, exist_ok=True)
    stamp = folder / "model.json"
    stamp.unlink(missing_ok=True)

    # the runner caps its C++ make at four jobs unless told otherwise
    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = jobs or os.cpu_count() or 1
    log = folder / "build.log"
    make_flags = os.environ.get("MAKEFLAGS")
    os.environ["MAKEFLAGS"] = f"{make_flags or ''} {make_overrides}".strip()
    options = [*BUILD_ARGS, *(COVERAGE_ARGS if coverage else [])] if verilator else []
    try:
        # the runner exits when the simulator is not on PATH
        runner = cocotb_runner.get_runner(simulator)
        runner.build(sources=sources, includes=files.includes, defines=all_defines,
                     hdl_toplevel=toplevel, build_dir=folder,
                     build_args=[*options, *build_args],
                     timescale=TIMESCALE, log_file=log)
    except (RuntimeError, SystemExit) as error:
        tail = "\n".join(log.read_text(errors="replace").splitlines()[-60:]) if log.exists() else ""
        raise RuntimeError(f"model build of {toplevel} failed ({error}), log {log}:\n{tail}") from None
    finally:
        if make_flags is None:
            del os.environ["MAKEFLAGS"]
        else:
            os.environ["MAKEFLAGS"] = make_flags

    marker = "%Warning" if verilator else "warning:"
    warnings = sum(1 for line in log.read_text(errors="replace").splitlines()
                   if marker in line)
    stamp.write_text(json.dumps({"toplevel": toplevel,
                                 "simulator": simulator,
                                 "sources": [str(source) for source in sources],
                                 "defines": {key: str(value) for key, value in all_defines.items()},
                                 "coverage": coverage,
                                 "warnings": warnings}, indent=1))
    print(f"built {toplevel} in {folder}, {warnings} {simulator} warnings")
    return folder


def build_top(jobs: int | None = None, coverage: bool = False) -> Path:
    """Top level with every bound checker of dv/sva/."""
    checkers = sorted((DV / "sva").glob("*.sv"))
    return build(TOP, TOP_LIST, extra=checkers, jobs=jobs, coverage=coverage)


def build_chain(jobs: int | None = None, coverage: bool = False) -> Path:
    """Chain wrapper of six chips with every bound checker of dv/sva/.

    epc_top is verilated once as a hierarchy block (dv/chain/hier.vlt).
    """
    file_list = DV / "chain" / "sim.f"
    files = read_file_list(file_list)
    if not files.toplevel:
        raise ValueError(f"{file_list} has no --top-module line")
    checkers = sorted((DV / "sva").glob("*.sv"))
    return build(files.toplevel, file_list, extra=[DV / "chain" / "hier.vlt", *checkers],
                 jobs=jobs, build_args=["--hierarchical"], coverage=coverage)


def build_unit(unit: str, jobs: int | None = None, coverage: bool = False) -> Path:
    """Unit testbench model described by dv/unit/<unit>/sim.f."""
    file_list = DV / "unit" / unit / "sim.f"
    files = read_file_list(file_list)
    if not files.toplevel:
        raise ValueError(f"{file_list} has no --top-module line")
    return build(files.toplevel, file_list, jobs=jobs, coverage=coverage)


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
def _results(path: Path) -> tuple:
    """(tests run, failure texts) from a results file.

    A skipped test does not count as run, and it is a failure unless the
    known-issues list names it as ``<module>.py::<test>`` or ``<module>.<test>``.
    """
    tests, failures = 0, []
    for case in ElementTree.parse(path).getroot().iter("testcase"):
        if case.find("skipped") is not None:
            module, name = case.get("classname", ""), case.get("name", "")
            if not in_known_issues([f"{module}.py::{name}", f"{module}.{name}"]):
                failures.append(f"{name}: skipped, and the known-issues list does not name "
                                f"{module}.py::{name}")
            continue
        tests += 1
        for problem in [*case.findall("failure"), *case.findall("error")]:
            lines = (problem.text or "").strip().splitlines()
            message = problem.get("message") or (lines[-1] if lines else "failed")
            failures.append(f"{case.get('name')}: {message}")
    return tests, failures


def run(toplevel: str, test_module, testcase=None, seed: int = SEED, build_dir=None,
        plusargs=(), extra_env=None) -> Path:
    """Run a cocotb test module on a built model and check its results.

    ``test_module`` is a module name or the path of its file (pass
    ``__file__``). ``testcase`` selects one or more cocotb tests by name.
    Plusargs in EPC_PLUSARGS are added to every run, which is how the mutant
    runner selects its fault.
    Fails unless the results file lists at least one test, no failure and no
    skipped test that the known-issues list does not name.
    Returns the results file.
    """
    from cocotb_tools import runner as cocotb_runner

    folder = model_dir(toplevel, build_dir)
    stamp_file = folder / "model.json"
    model = json.loads(stamp_file.read_text()) if stamp_file.is_file() else {}
    simulator = model.get("simulator", "verilator")
    verilator = simulator == "verilator"
    binary = folder / (toplevel if verilator else "sim.vvp")
    if not model or not binary.is_file():
        raise AssertionError(f"no model of {toplevel} in {folder}, run make models first")

    module_path = Path(str(test_module))
    if module_path.suffix == ".py":
        module = module_path.stem
        module_folder = str(module_path.resolve().parent)
        if module_folder not in sys.path:
            sys.path.insert(0, module_folder)
    else:
        module = str(test_module)

    cases = [testcase] if isinstance(testcase, str) else list(testcase or [])
    label = "-".join([module, *cases, f"s{seed}"])
    run_dir = build_root() / "run" / toplevel / label
    run_dir.mkdir(parents=True, exist_ok=True)

    # Verilator takes a seed of 0 as a request for a random one
    verilator_seed = seed % 0x7FFF_FFFF or 1
    run_plusargs = [*RUN_PLUSARGS, f"+verilator+seed+{verilator_seed}"] if verilator else []
    run_plusargs += plusargs
    run_env = dict(extra_env or {})

    # coverage files are named per run, so a repeated label keeps both
    stamp = uuid.uuid4().hex[:12]
    coverage_file = run_dir / f"coverage-{stamp}.dat" if model.get("coverage") else None
    if coverage_file:
        run_plusargs.append(f"+verilator+coverage+file+{coverage_file}")
    if os.environ.get("EPC_FCOV"):
        run_env["EPC_FCOV_FILE"] = str(Path(os.environ["EPC_FCOV"]) / f"{label}-{stamp}.json")
    results = run_dir / "results.xml"
    results.unlink(missing_ok=True)
    log = run_dir / "sim.log"

    runner = cocotb_runner.get_runner(simulator)
    exit_note = ""
    try:
        runner.test(test_module=module, hdl_toplevel=toplevel, hdl_toplevel_lang="verilog",
                    build_dir=folder,
                    test_dir=run_dir, testcase=cases or None, seed=seed,
                    plusargs=[*run_plusargs, *os.environ.get("EPC_PLUSARGS", "").split()],
                    extra_env=run_env, results_xml=str(results),
                    log_file=log)
    except SystemExit as error:
        exit_note = f", simulator exit {error.code}"
    except RuntimeError as error:
        exit_note = f", {error}"

    def tail() -> str:
        lines = log.read_text(errors="replace").splitlines() if log.exists() else []
        return "\n".join(lines[-80:])

    if not results.is_file():
        raise AssertionError(f"{label}: no results file{exit_note}, log {log}:\n{tail()}")
    tests, failures = _results(results)
    if tests == 0:
        raise AssertionError(f"{label}: no cocotb test ran{exit_note}, log {log}"
                             + "".join(f"\n{failure}" for failure in failures))
    if failures or exit_note:
        raise AssertionError(f"{label}: {len(failures)} failures in {tests} tests run"
                             f"{exit_note}: " + "; ".join(failures)
                             + f"\nlog {log}:\n{tail()}")
    if coverage_file and not coverage_file.is_file():
        raise AssertionError(f"{label}: the coverage model wrote no {coverage_file.name}, log {log}")
    return results


# ----------------------------------------------------------------------------
# Known issues
# ----------------------------------------------------------------------------
def known_issues() -> list:
    """Lines of the known-issues list. Fails when the list does not exist."""
    if not KNOWN_ISSUES.is_file():
        raise FileNotFoundError(f"known-issues list {KNOWN_ISSUES} does not exist")
    return [line.strip() for line in KNOWN_ISSUES.read_text().splitlines() if line.strip()]


def in_known_issues(names) -> bool:
    """True if a line of the known-issues list names one of ``names``.

    A name counts only as a whole word, so test_x matches neither test_x.py,
    test_x[case] nor test_x_more.
    """
    lines = known_issues()
    for name in filter(None, names):
        pattern = re.compile(r"(?<![\w.])" + re.escape(name) + r"(?![\w.\[])")
        if any(pattern.search(line) for line in lines):
            return True
    return False


# ----------------------------------------------------------------------------
# Command line
# ----------------------------------------------------------------------------
def _build_one(name: str, jobs: int, coverage: bool = False) -> Path:
    if name == "top":
        return build_top(jobs, coverage)
    if name == "chain":
        return build_chain(jobs, coverage)
    return build_unit(name, jobs, coverage)


def main() -> int:
    parser = argparse.ArgumentParser(description="Build Verilator models for the tests.")
    parser.add_argument("--build", help="build folder, default build/ in the repository")
    parser.add_argument("--jobs", type=int, default=os.cpu_count(), help="C++ compile jobs")
    parser.add_argument("--coverage", action="store_true", help="build with line coverage")
    parser.add_argument("models", nargs="+", help="top, chain, or the name of a folder in dv/unit")
    arguments = parser.parse_args()
    if arguments.build:
        os.environ["EPC_BUILD"] = str(Path(arguments.build).resolve())

    # Models build side by side: each spends minutes in single-threaded
    # Verilator passes before its C++ compile can use the other cores.
    failed = []
    with ProcessPoolExecutor(max_workers=len(arguments.models)) as pool:
        builds = {name: pool.submit(_build_one, name, arguments.jobs, arguments.coverage)
                  for name in arguments.models}
        for name, future in builds.items():
            try:
                future.result()
            except (OSError, ValueError, RuntimeError) as error:
                print(f"error: {error}", file=sys.stderr)
                failed.append(name)
    if failed:
        print(f"error: model builds failed: {' '.join(failed)}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())

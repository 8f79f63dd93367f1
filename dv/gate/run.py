# ============================================================================
# run.py : top-level cocotb test on the synthesized netlist
# ============================================================================
"""Build an Icarus model of the ASAP7 netlist and run one cocotb test on it.

    python dv/gate/run.py --build DIR --netlist FILE --cells FILE --ivl-base DIR TEST CASE

The bound checkers are not part of the model, because they name RTL signals
that synthesis has removed.
"""

import argparse
import os
import sys
import time
from pathlib import Path

DV = Path(__file__).resolve().parents[1]
if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))

import sim  # noqa: E402

MACROS = sorted((DV / "gate" / "macros").glob("*.v"))


def main() -> int:
    parser = argparse.ArgumentParser(description="Run a cocotb test on the netlist.")
    parser.add_argument("--build", required=True, help="gate-level build folder")
    parser.add_argument("--netlist", required=True, help="synthesized netlist of epc_top")
    parser.add_argument("--cells", required=True, help="cell models written by cells.tcl")
    parser.add_argument("--ivl-base", required=True, help="Icarus base folder (iverilog -B)")
    parser.add_argument("test", help="test module, relative to dv/")
    parser.add_argument("case", help="cocotb test in the module")
    arguments = parser.parse_args()

    build = Path(arguments.build).resolve()
    os.environ["EPC_BUILD"] = str(build)
    sources = [Path(arguments.netlist), Path(arguments.cells), *MACROS]
    for source in sources:
        if not source.is_file():
            print(f"error: {source} does not exist", file=sys.stderr)
            return 1

    # model
    start = time.monotonic()
    try:
        folder = sim.build(sim.TOP, extra=sources, build_dir=build / "sim", simulator="icarus",
                           build_args=["-B", str(Path(arguments.ivl_base).resolve())])
    except RuntimeError as error:
        print(f"error: {error}", file=sys.stderr)
        return 1
    print(f"netlist model built in {time.monotonic() - start:.0f} s")

    # test
    start = time.monotonic()
    try:
        sim.run(sim.TOP, DV / arguments.test, testcase=arguments.case, build_dir=folder)
    except AssertionError as error:
        print(f"error: {error}", file=sys.stderr)
        return 1
    print(f"{arguments.test}::{arguments.case} passed on the netlist "
          f"in {time.monotonic() - start:.0f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())

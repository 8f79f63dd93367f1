#!/usr/bin/env python3
# ============================================================================
# boundary.py : unit outputs that are not driven by a flop
# ============================================================================

import collections
import json
import re
import sys

FLOPS = {"$dff", "$adff", "$dffe", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff",
         "$aldffe", "$dffsr", "$dffsre"}


def drivers_of(module):
    drivers = {}
    for name, cell in module["cells"].items():
        directions = cell.get("port_directions", {})
        for port, bits in cell["connections"].items():
            if directions.get(port) == "output":
                for bit in bits:
                    if isinstance(bit, int):
                        drivers[bit] = (name, cell["type"])
    return drivers


def unit_outputs(module):
    # Each unregistered output bit is traced back through logic to find
    # the unit inputs that reach it within the cycle.
    cells = module["cells"]
    drivers = drivers_of(module)
    inputs = {}
    for name, port in module["ports"].items():
        if port["direction"] == "input":
            for bit in port["bits"]:
                if isinstance(bit, int):
                    inputs[bit] = name
    cone = {}

    def sources(bit):
        if bit in cone:
            return cone[bit]
        cone[bit] = frozenset()
        if bit in inputs:
            found = frozenset([inputs[bit]])
        elif bit not in drivers:
            found = frozenset()
        else:
            name, kind = drivers[bit]
            found = set()
            if kind.startswith("$") and kind not in FLOPS:
                cell = cells[name]
                for port, bits in cell["connections"].items():
                    if cell["port_directions"].get(port) == "input":
                        for source in bits:
                            if isinstance(source, int):
                                found |= sources(source)
            found = frozenset(found)
        cone[bit] = found
        return found

    result = []
    for name, port in module["ports"].items():
        if port["direction"] != "output":
            continue
        kinds = collections.Counter()
        reached = set()
        for bit in port["bits"]:
            if not isinstance(bit, int):
                kinds["constant"] += 1
            elif bit in inputs:
                kinds["input"] += 1
                reached.add(inputs[bit])
            elif bit not in drivers:
                kinds["undriven"] += 1
            elif drivers[bit][1] in FLOPS or not drivers[bit][1].startswith("$"):
                kinds["flop"] += 1
            else:
                found = sources(bit)
                kinds["logic from input" if found else "logic after flop"] += 1
                reached |= found
        if set(kinds) - {"flop", "constant"}:
            result.append((name, len(port["bits"]), kinds, sorted(reached)))
    return result


def consumers_of(top):
    loads = collections.defaultdict(set)
    for name, cell in top["cells"].items():
        directions = cell.get("port_directions", {})
        for port, bits in cell["connections"].items():
            if directions.get(port) != "output":
                for bit in bits:
                    if isinstance(bit, int):
                        label = re.sub(r"\[\d+\]", "[*]", f"{name}.{port}")
                        loads[bit].add(label if not name.startswith("$") else "epc_top logic")
    for name, port in top["ports"].items():
        if port["direction"] == "output":
            for bit in port["bits"]:
                loads[bit].add(f"pin {name}")
    return loads


def main(path):
    design = json.load(open(path))["modules"]
    top = design["epc_top"]
    loads = consumers_of(top)
    sys.setrecursionlimit(200000)
    seen = set()
    for instance, cell in sorted(top["cells"].items()):
        kind = cell["type"]
        if kind.startswith("$") or kind.split("$")[0] in seen:
            continue
        # the 24 receivers are alike, so the first one stands for all
        seen.add(kind.split("$")[0])
        for port, width, kinds, reached in unit_outputs(design[kind]):
            targets = set()
            for bit in cell["connections"][port]:
                if isinstance(bit, int):
                    targets |= loads[bit]
            shown = ", ".join(f"{count} {label}" for label, count in sorted(kinds.items()))
            print(f"{instance}.{port} [{width}]: {shown}")
            if reached:
                print(f"    from inputs {', '.join(reached)}")
            print(f"    to {', '.join(sorted(targets))}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1]))

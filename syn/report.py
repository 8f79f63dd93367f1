#!/usr/bin/env python3
# ============================================================================
# report.py : cells, area and slack per unit
# ============================================================================
import json
import re
import sys
from pathlib import Path

folder = Path(sys.argv[1])
modules = json.loads((folder / "stat.json").read_text())["modules"]

# ----------------------------------------------------------------------------
# Area per unit
# ----------------------------------------------------------------------------
units = {}
for name, stat in modules.items():
    if "$" not in name:
        continue
    unit = re.sub(r"^g_\w+\[\d+\]\.", "", name.split("$", 1)[1].split(".", 1)[1])
    entry = units.setdefault(unit, {"count": 0, "cells": 0, "area": 0.0, "seq": 0.0})
    entry["count"] += 1
    entry["cells"] += stat["num_cells"]
    entry["area"] += stat["area"]
    entry["seq"] += stat["sequential_area"]

# ----------------------------------------------------------------------------
# Slack per unit
# ----------------------------------------------------------------------------
slack = {}
timing = (folder / "timing.rpt").read_text().splitlines()
for line in timing:
    fields = line.split()
    if len(fields) == 4 and re.fullmatch(r"-?\d+\.\d", fields[1]):
        slack[fields[0]] = (float(fields[1]), int(fields[2]))

lines = [f"{'unit':16} {'copies':>6} {'cells':>8} {'area um2':>10} {'seq um2':>9} "
         f"{'worst ps':>9} {'failing':>8}"]
for unit, entry in sorted(units.items(), key=lambda item: -item[1]["area"]):
    worst, failing = slack.get(unit, (float("nan"), 0))
    lines.append(f"{unit:16} {entry['count']:6d} {entry['cells']:8d} {entry['area']:10.1f} "
                 f"{entry['seq']:9.1f} {worst:9.1f} {failing:8d}")
lines.append(f"{'total':16} {'':6} {sum(e['cells'] for e in units.values()):8d} "
             f"{sum(e['area'] for e in units.values()):10.1f} "
             f"{sum(e['seq'] for e in units.values()):9.1f}")

# ----------------------------------------------------------------------------
# Nets read by three or more units
# ----------------------------------------------------------------------------
# The clock is not timed before placement, so it is the only shared net
# allowed without a slack. Every reset copy is read by one unit.
if not any(line.startswith("kind ") for line in timing):
    sys.exit(f"error: no table of shared nets in {folder / 'timing.rpt'}")
shared = [line.split() for line in timing if line.startswith("net ")]
untimed = [fields[1] for fields in shared if fields[3] == "none"]
timed = sorted((float(fields[3]), fields[1], int(fields[2]))
               for fields in shared if fields[3] != "none")
lines.append("")
lines.append(f"nets read by three or more units: {len(shared)}, not timed: {', '.join(untimed)}")
if timed:
    worst, net, readers = timed[0]
    lines.append(f"worst slack through a shared net: {worst:.1f} ps on {net} ({readers} readers)")

# ----------------------------------------------------------------------------
# Nets between units below the margin
# ----------------------------------------------------------------------------
if not any(line.startswith("edge ") and line.split()[1] == "net" for line in timing):
    sys.exit(f"error: no table of nets between units in {folder / 'timing.rpt'}")
edges = [line.split() for line in timing if line.startswith("edge ")][1:]
lines.append(f"nets between units below the margin: {len(edges)}")
for fields in edges:
    lines.append(f"  {fields[1]:32} {float(fields[3]):8.1f} ps  from {fields[2]}  to {fields[4]}")
text = "\n".join(lines) + "\n"
(folder / "summary.txt").write_text(text)
print(text, end="")
if set(untimed) - {"clk"}:
    sys.exit("error: shared nets without a timed path: " + ", ".join(untimed))

#!/usr/bin/env python3
# ============================================================================
# report.py : summary of finished partition layouts
# ============================================================================

import json
import math
import re
import sys
from pathlib import Path

PLATFORM = "asap7"
VARIANT = "base"

ELAPSED = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*"
                     r"Peak memory: (\d+)KB")
CORNER = re.compile(r"^(\w+)\s+(setup|hold)\s+worst_slack\s+(\S+)\s+"
                    r"total_negative_slack\s+(\S+)\s*$")
ASYNC = re.compile(r"^(\w+)\s+(recovery|removal)\s+worst_slack\s+(\S+)\s*$")
CORNERS = ("WC", "BC")
USAGE = re.compile(r"^\s+([A-Za-z][A-Za-z -]*?)\s{2,}(\d+)\s+(\d+(?:\.\d+)?)\s*$")
PHYSICAL_ONLY = ("Fill cell", "Tap cell", "Macro", "Total")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


# A slack of INF means a check with no path, which is as unreadable as text
def number(text, path):
    try:
        value = float(text)
    except (TypeError, ValueError):
        value = math.nan
    if not math.isfinite(value):
        raise ReportError(f"'{text}' is not a finite number in {path}")
    return value


def read_metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"no {key} in {path}")
    return number(metrics[key], path)


# The slacks are printed to 0.01 ps, so -0.00 is a negative slack and keeps
# its sign through float() and worst().
def negative(value):
    return math.copysign(1.0, value) < 0


def worst(values):
    return min(values, key=lambda value: (value, not negative(value)))


# ----------------------------------------------------------------------------
# Sections
# ----------------------------------------------------------------------------
def corner_slack(reports):
    path = reports / "6_corners.rpt"
    slack = {}
    for line in read_text(path).splitlines():
        if not line.strip():
            continue
        match = CORNER.match(line)
        if match:
            corner, check, worst_text, total_text = match.groups()
            slack[(corner, check)] = (number(worst_text, path), number(total_text, path))
            continue
        match = ASYNC.match(line)
        if not match:
            raise ReportError(f"cannot parse '{line}' in {path}")
        corner, check, worst_text = match.groups()
        slack[(corner, check)] = (number(worst_text, path), 0.0)
    needed = [(corner, check) for corner in CORNERS
              for check in ("setup", "hold", "recovery", "removal")]
    for corner, check in needed:
        if (corner, check) not in slack:
            raise ReportError(f"no {corner} {check} line in {path}")
    return slack


def cell_usage(logs):
    # report_cell_usage counts fill and tap cells too, so they are left out
    path = logs / "6_report.log"
    text = read_text(path)
    start = text.find("Cell type report:")
    if start < 0:
        raise ReportError(f"no cell type report in {path}")
    rows = {}
    for line in text[start:].splitlines()[1:]:
        match = USAGE.match(line)
        if not match:
            break
        rows[match.group(1).strip()] = (int(match.group(2)), float(match.group(3)))
    if "Total" not in rows:
        raise ReportError(f"cannot parse the cell type report in {path}")
    cells = sum(count for name, (count, _) in rows.items() if name not in PHYSICAL_ONLY)
    area = sum(area for name, (_, area) in rows.items() if name not in PHYSICAL_ONLY)
    return cells, area


def routing_drc(logs, reports):
    path = logs / "5_2_route.json"
    metrics = json.loads(read_text(path))
    read_text(reports / "5_route_drc.rpt")
    return int(read_metric(metrics, "detailedroute__route__drc_errors", path))


def run_cost(logs):
    seconds = 0.0
    peak_kb = 0
    steps = 0
    for path in sorted(logs.glob("*.log")):
        for line in path.read_text(errors="replace").splitlines():
            match = ELAPSED.search(line)
            if match:
                hours, minutes, secs, memory = match.groups()
                seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
                peak_kb = max(peak_kb, int(memory))
                steps += 1
    if steps == 0:
        raise ReportError(f"no step times in {logs}")
    return seconds, peak_kb


# ----------------------------------------------------------------------------
# One partition
# ----------------------------------------------------------------------------
def partition(work):
    work = Path(work)
    unit = work.name
    logs = work / "logs" / PLATFORM / unit / VARIANT
    reports = work / "reports" / PLATFORM / unit / VARIANT

    final_path = logs / "6_report.json"
    final = json.loads(read_text(final_path))
    core_area = read_metric(final, "finish__design__core__area", final_path)
    macros = int(read_metric(final, "finish__design__instance__count__macros", final_path))
    macro_area = read_metric(final, "finish__design__instance__area__macros", final_path)

    slack = corner_slack(reports)
    cells, cell_area = cell_usage(logs)
    drc = routing_drc(logs, reports)
    seconds, peak_kb = run_cost(logs)

    return {
        "unit": unit,
        "cells": cells,
        "core_area": core_area,
        "utilization": (cell_area + macro_area) / core_area * 100.0,
        "macros": macros,
        "setup_wc": slack[("WC", "setup")][0],
        "setup_tns_wc": slack[("WC", "setup")][1],
        "setup_bc": slack[("BC", "setup")][0],
        "hold_wc": slack[("WC", "hold")][0],
        "hold_tns_wc": slack[("WC", "hold")][1],
        "hold_bc": slack[("BC", "hold")][0],
        "recovery": worst(slack[(corner, "recovery")][0] for corner in CORNERS),
        "removal": worst(slack[(corner, "removal")][0] for corner in CORNERS),
        "drc": drc,
        "minutes": seconds / 60.0,
        "peak_gb": peak_kb / 1024.0 / 1024.0,
    }


def met(row):
    slacks = ("setup_wc", "setup_bc", "hold_wc", "hold_bc", "recovery", "removal")
    return not any(negative(row[name]) for name in slacks) and row["drc"] == 0


# A partition that misses a target fails the summary as a missing report does.
def main(paths):
    if not paths:
        print("usage: report.py <partition build folder>...", file=sys.stderr)
        return 1
    header = ("Partition", "Cells", "Core um2", "Util %", "Macros", "Setup WC", "TNS WC",
              "Setup BC", "Hold WC", "TNS WC", "Hold BC", "Recovery", "Removal", "DRC",
              "Minutes", "Peak GB", "Targets")
    print("{:<12} {:>7} {:>9} {:>6} {:>6} {:>9} {:>9} {:>9} {:>8} {:>8} {:>8} {:>8} {:>8} "
          "{:>5} {:>7} {:>7}  {}".format(*header))
    status = 0
    for path in paths:
        try:
            row = partition(path)
        except (ReportError, json.JSONDecodeError) as error:
            print(f"error: {Path(path).name}: {error}", file=sys.stderr)
            status = 1
            continue
        outcome = "met" if met(row) else "missed"
        if outcome == "missed":
            status = 1
        print("{unit:<12} {cells:>7} {core_area:>9.0f} {utilization:>6.1f} {macros:>6} "
              "{setup_wc:>9.1f} {setup_tns_wc:>9.1f} {setup_bc:>9.1f} {hold_wc:>8.1f} "
              "{hold_tns_wc:>8.1f} {hold_bc:>8.1f} {recovery:>8.1f} {removal:>8.1f} {drc:>5} "
              "{minutes:>7.1f} {peak_gb:>7.2f}  ".format(**row) + outcome)
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))

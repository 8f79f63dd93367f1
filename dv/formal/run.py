#!/usr/bin/env python3
# ============================================================================
# run.py : runs the SymbiYosys proofs and prints their summary
# ============================================================================
"""Run every proof of dv/formal with sby and print one line per proof.

    python dv/formal/run.py [--build DIR] [--jobs N] [--timeout S] [NAME ...]

A proof passes only when sby reports PASS, and a cover task also needs at
least one cover statement reached. A failed, undecided, timed-out or crashed
run fails the whole target.
"""

from __future__ import annotations

import argparse
import os
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]

# ----------------------------------------------------------------------------
# Proof list: name, unit, sby file, task
# ----------------------------------------------------------------------------
PROOFS = [
    ("crc16_step",               "epc_crc16_d32",                      "epc_crc16.sby",      "prove"),
    ("crc16_reaches_zero",       "epc_crc16_d32",                      "epc_crc16.sby",      "cover"),
    ("lane_frame_sync",          "epc_lane_rx",                        "epc_lane_sync.sby",  "prove"),
    ("lane_reaches_valid",       "epc_lane_rx",                        "epc_lane_sync.sby",  "cover"),
    ("bx_timeline",              "epc_bx_timer",                       "epc_bx_timer.sby",   "prove"),
    ("bx_reaches_wrap",          "epc_bx_timer",                       "epc_bx_timer.sby",   "cover"),
    ("commit_epoch_drain",       "epc_cfg_commit (delays 0, 0, 1)",    "epc_cfg_commit.sby", "delays011"),
    ("commit_epoch_drain_124",   "epc_cfg_commit (delays 1, 2, 4)",    "epc_cfg_commit.sby", "delays124"),
    ("commit_reaches_drain",     "epc_cfg_commit (delays 0, 0, 1)",    "epc_cfg_commit.sby", "cover011"),
    ("commit_reaches_drain_124", "epc_cfg_commit (delays 1, 2, 4)",    "epc_cfg_commit.sby", "cover124"),
    ("failover_latches",         "epc_align_failover (LANES=4)",       "epc_failover.sby",   "lanes4"),
    ("failover_reaches_held",    "epc_align_failover (LANES=4)",       "epc_failover.sby",   "cover4"),
    ("topn_count_8",             "epc_topn_count, _prefix (WIDTH=8)",  "epc_topn_count.sby", "width8"),
    ("topn_count_13",            "epc_topn_count, _prefix (WIDTH=13)", "epc_topn_count.sby", "width13"),
    ("topn_reaches_fourth",      "epc_topn_count, _prefix (WIDTH=13)", "epc_topn_count.sby", "cover13"),
    ("apb_handshake",            "epc_cfg_apb",                        "epc_cfg_apb.sby",    "prove"),
    ("apb_reaches_window",       "epc_cfg_apb",                        "epc_cfg_apb.sby",    "cover"),
    ("monitor_saturation",       "epc_monitor (COUNT_W=8)",            "epc_monitor.sby",    "prove"),
    ("monitor_reaches_max",      "epc_monitor (COUNT_W=8)",            "epc_monitor.sby",    "cover"),
]


def sby_settings(path: Path, task: str | None) -> dict:
    """Mode, depth and engine of one task of an .sby file."""
    settings = {}
    section = None
    for raw in path.read_text().splitlines():
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        header = re.fullmatch(r"\[(\w+)\]", line)
        if header:
            section = header.group(1)
            continue
        match = re.fullmatch(r"(?:(\w+):\s*)?(.*)", line)
        prefix, body = match.group(1), match.group(2)
        if prefix and prefix != task:
            continue
        if section == "options":
            key, _, value = body.partition(" ")
            settings[key] = value.strip()
        elif section == "engines":
            settings.setdefault("engine", body)
    return settings


def kind_of(settings: dict) -> str:
    mode = settings.get("mode", "")
    depth = settings.get("depth", "20")
    engine = settings.get("engine", "")
    if mode == "prove" and engine.startswith("abc pdr"):
        return "proof (PDR)"
    if mode == "prove":
        return f"proof (k-induction, depth {depth})"
    if mode == "cover":
        return f"cover (depth {depth})"
    return f"bounded (depth {depth})"


def run_one(entry, build: Path, timeout: float) -> dict:
    name, unit, sby_file, task = entry
    settings = sby_settings(HERE / sby_file, task)
    folder = build / name
    command = ["sby", "-f", "-d", str(folder), sby_file] + ([task] if task else [])
    environment = dict(os.environ, TMPDIR="/tmp")
    start = time.monotonic()
    try:
        finished = subprocess.run(command, cwd=HERE, env=environment, capture_output=True,
                                  text=True, timeout=timeout)
        output = finished.stdout + finished.stderr
        done = re.findall(r"DONE \((\w+), rc=(\d+)\)", output)
        result = done[-1][0] if done else "ERROR"
        if finished.returncode != 0 and result == "PASS":
            result = "ERROR"

        # sby passes a cover task that has no cover statement left
        reached = "Reached cover statement" in output
        if settings.get("mode") == "cover" and result == "PASS" and not reached:
            result = "NOCOVER"
    except subprocess.TimeoutExpired:
        result = "TIMEOUT"
    elapsed = time.monotonic() - start
    return {"name": name, "unit": unit, "engine": settings.get("engine", "?"),
            "kind": kind_of(settings), "result": result, "time": elapsed,
            "log": folder / "logfile.txt"}


def main() -> int:
    parser = argparse.ArgumentParser(description="Run the formal proofs.")
    parser.add_argument("--build", default=str(ROOT / "build" / "formal"), help="work folder")
    parser.add_argument("--jobs", type=int, default=3, help="proofs run side by side")
    parser.add_argument("--timeout", type=float, default=600, help="seconds per proof")
    parser.add_argument("names", nargs="*", help="proofs to run, default all")
    arguments = parser.parse_args()

    selected = [entry for entry in PROOFS if not arguments.names or entry[0] in arguments.names]
    unknown = set(arguments.names) - {entry[0] for entry in PROOFS}
    if unknown or not selected:
        print(f"error: unknown proof names: {' '.join(sorted(unknown))}", file=sys.stderr)
        return 1

    build = Path(arguments.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    start = time.monotonic()
    with ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
        results = list(pool.map(lambda entry: run_one(entry, build, arguments.timeout), selected))
    total = time.monotonic() - start

    # summary
    print()
    print(f"{'Proof':<25} {'Unit':<36} {'Engine':<15} {'Kind':<32} {'Result':<8} {'Time':>7}")
    for result in results:
        print(f"{result['name']:<25} {result['unit']:<36} {result['engine']:<15} "
              f"{result['kind']:<32} {result['result']:<8} {result['time']:6.1f}s")
    failed = [result for result in results if result["result"] != "PASS"]
    print(f"{total:.1f} s wall time with {arguments.jobs} jobs")
    print(f"{len(results) - len(failed)} passed, {len(failed)} failed")
    for result in failed:
        print(f"error: {result['name']} {result['result']}, log {result['log']}", file=sys.stderr)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())

#!/usr/bin/env python3
# ============================================================================
# run.py : lay out partitions side by side within the machine's memory
# ============================================================================

import argparse
import os
import shlex
import signal
import subprocess
import sys
import time
from pathlib import Path

PNR_HOME = Path(__file__).resolve().parent
CONFIG = PNR_HOME / "config.mk"
UNITS = PNR_HOME / "units"

# The placement phase runs synthesis to global routing, the routing phase
# detailed routing, the final report and the corner timing.
PLACE_SHARE = 0.15
PLACE_MIN_GB = 1.0
PLACE_THREADS = 2
LARGE_GB = 10.0
POLL_SECONDS = 10


# ----------------------------------------------------------------------------
# Partitions
# ----------------------------------------------------------------------------
class Partition:
    def __init__(self, name, work, memory_gb):
        self.name = name
        self.work = work
        self.memory_gb = memory_gb
        self.state = "place"
        self.process = None
        self.reserved = 0.0
        self.threads = 0
        self.started = 0.0

    @property
    def place_gb(self):
        return max(PLACE_MIN_GB, PLACE_SHARE * self.memory_gb)


def flow_command(flow_home, partition, threads, *targets):
    return ["make", "--no-print-directory", "-f", f"{flow_home}/Makefile",
            f"DESIGN_CONFIG={CONFIG}", f"UNIT={partition.name}",
            f"WORK_HOME={partition.work}", f"NUM_CORES={threads}", *targets]


def memory_gb(name):
    command = ["make", "--no-print-directory", "-s", "-f", str(CONFIG), f"UNIT={name}",
               "--eval", "pnr-memory: ; @echo $(PNR_MEMORY_GB)", "pnr-memory"]
    result = subprocess.run(command, capture_output=True, text=True)
    text = result.stdout.strip()
    try:
        value = float(text)
    except ValueError:
        value = 0.0
    if result.returncode != 0 or value <= 0.0:
        raise SystemExit(f"error: {name}: no PNR_MEMORY_GB in {UNITS / (name + '.mk')}"
                         f" ({result.stderr.strip() or text!r})")
    return value


def machine_gb(field):
    for line in Path("/proc/meminfo").read_text().splitlines():
        if line.startswith(field + ":"):
            return int(line.split()[1]) / 1e6
    raise SystemExit(f"error: no {field} in /proc/meminfo")


# ----------------------------------------------------------------------------
# Phases
# ----------------------------------------------------------------------------
def start(partition, flow_home, threads, reserved):
    partition.work.mkdir(parents=True, exist_ok=True)
    log = partition.work / "flow.log"
    if partition.state == "place":
        steps = [(flow_command(flow_home, partition, threads, "grt"), log, "a")]
    else:
        corners = flow_command(flow_home, partition, threads, "run",
                               f"RUN_SCRIPT={PNR_HOME / 'corners.tcl'}",
                               "RUN_LOG_NAME_STEM=6_corners")
        steps = [(flow_command(flow_home, partition, threads), log, "a"),
                 (corners, partition.work / "corners.log", "w")]
    script = " && ".join(f"{shlex.join(command)} {'>>' if mode == 'a' else '>'} "
                         f"{shlex.quote(str(path))} 2>&1" for command, path, mode in steps)
    partition.process = subprocess.Popen(["sh", "-c", script], start_new_session=True)
    partition.reserved = reserved
    partition.threads = threads
    partition.started = time.monotonic()
    print(f"{time.strftime('%H:%M:%S')} {partition.name}: {partition.state} started, "
          f"{threads} threads, {reserved:.1f} GB reserved", flush=True)


def finish(partition):
    status = partition.process.returncode
    minutes = (time.monotonic() - partition.started) / 60.0
    phase = partition.state
    if status == 0:
        partition.state = "route" if phase == "place" else "done"
    else:
        partition.state = "failed"
        log = partition.work / ("corners.log" if (partition.work / "corners.log").exists()
                                and phase == "route" else "flow.log")
        tail = log.read_text(errors="replace").splitlines()[-20:] if log.exists() else []
        print("\n".join(tail), flush=True)
    print(f"{time.strftime('%H:%M:%S')} {partition.name}: {phase} "
          f"{'passed' if status == 0 else 'failed'} after {minutes:.0f} min", flush=True)
    partition.process = None
    partition.reserved = 0.0
    partition.threads = 0


# Routing phases start first, largest first, and placements fill the rest.
def schedule(partitions, flow_home, cores, budget):
    running = [p for p in partitions if p.process is not None]
    used = sum(p.reserved for p in running)
    threads = sum(p.threads for p in running)
    available = machine_gb("MemAvailable")
    routes = [p for p in partitions if p.state == "route" and p.process is None]
    places = [p for p in partitions if p.state == "place" and p.process is None]

    for partition in routes:
        need = min(partition.memory_gb, budget)
        if used + need > budget or (running and need > available):
            continue
        count = cores if partition.memory_gb >= LARGE_GB else max(1, min(4, cores))
        start(partition, flow_home, count, need)
        running.append(partition)
        used += need
        threads += count
        available -= need

    for partition in places:
        need = min(partition.place_gb, budget)
        if threads + PLACE_THREADS > 2 * cores:
            return
        if used + need > budget or (running and need > available):
            continue
        start(partition, flow_home, PLACE_THREADS, need)
        running.append(partition)
        used += need
        threads += PLACE_THREADS
        available -= need


def main():
    parser = argparse.ArgumentParser(description="Lay out partitions and judge them.")
    parser.add_argument("--build", required=True, type=Path)
    parser.add_argument("--cores", type=int, default=os.cpu_count())
    parser.add_argument("--budget-gb", type=float, default=0.0)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    flow_home = os.environ.get("FLOW_HOME", "")
    if not flow_home or not Path(flow_home, "Makefile").is_file():
        print("error: FLOW_HOME is not set to the OpenROAD flow scripts", file=sys.stderr)
        return 1
    for name in args.units:
        if not (UNITS / f"{name}.mk").is_file():
            print(f"error: no partition {UNITS / (name + '.mk')}", file=sys.stderr)
            return 1
    budget = args.budget_gb or 0.92 * machine_gb("MemTotal")
    signal.signal(signal.SIGTERM, lambda number, frame: sys.exit(128 + number))

    # largest first, since the largest partitions take longest
    partitions = [Partition(name, (args.build / name).resolve(), memory_gb(name))
                  for name in args.units]
    partitions.sort(key=lambda p: -p.memory_gb)
    print(f"{len(partitions)} partitions, {args.cores} cores, {budget:.1f} GB", flush=True)

    try:
        status = run(partitions, flow_home, args.cores, budget)
    finally:
        for partition in partitions:
            if partition.process is not None and partition.process.poll() is None:
                os.killpg(partition.process.pid, signal.SIGTERM)
    if status:
        return status

    failed = [p.name for p in partitions if p.state == "failed"]
    report = subprocess.run([sys.executable, str(PNR_HOME / "report.py")]
                            + [str(args.build / name) for name in args.units])
    if failed:
        print(f"error: flow failed for {', '.join(failed)}", file=sys.stderr)
    return 1 if failed or report.returncode != 0 else 0


def run(partitions, flow_home, cores, budget):
    while any(p.state in ("place", "route") for p in partitions):
        for partition in partitions:
            if partition.process is not None and partition.process.poll() is not None:
                finish(partition)
        schedule(partitions, flow_home, cores, budget)
        if any(p.process is not None for p in partitions):
            time.sleep(POLL_SECONDS)
        elif any(p.state in ("place", "route") for p in partitions):
            print("error: a partition needs more memory than the budget allows",
                  file=sys.stderr)
            return 1

    return 0


if __name__ == "__main__":
    sys.exit(main())

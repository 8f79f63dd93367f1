#!/usr/bin/env python3
# ============================================================================
# run.py : lay out partitions side by side within the machine's memory
# ============================================================================

import argparse
import fcntl
import hashlib
import os
import shlex
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

PNR_HOME = Path(__file__).resolve().parent
REPO_HOME = PNR_HOME.parent.parent
CONFIG = PNR_HOME / "config.mk"
UNITS = PNR_HOME / "units"
PLATFORM = "asap7"
VARIANT = "base"

# The placement phase runs synthesis to global routing, the routing phase
# detailed routing, the final report and the corner timing.
PLACE_SHARE = 0.15
PLACE_MIN_GB = 1.0
PLACE_THREADS = 2
LARGE_GB = 10.0
BUDGET_SHARE = 0.92
POLL_SECONDS = 10
STOP_SECONDS = 30
MEMORY_WAIT_SECONDS = 600

FLOW_FAILED = 10
CORNERS_FAILED = 11
STOP_SIGNALS = (signal.SIGINT, signal.SIGTERM, signal.SIGHUP, signal.SIGQUIT)

# Variables of make that choose what runs and where, not what is laid out
RUN_VARIABLES = ("UNIT", "BUILD", "NUM_CORES", "JOBS", "PYTHON", "FLOW_HOME")


# ----------------------------------------------------------------------------
# Machine
# ----------------------------------------------------------------------------
def meminfo_gb(field):
    for line in Path("/proc/meminfo").read_text().splitlines():
        if line.startswith(field + ":"):
            return int(line.split()[1]) / 1024.0 / 1024.0
    raise SystemExit(f"error: no {field} in /proc/meminfo")


# Resident memory of every process in a flow's session, in GB
def session_gb(session):
    page = os.sysconf("SC_PAGE_SIZE")
    total = 0
    for stat in Path("/proc").glob("[0-9]*/stat"):
        try:
            fields = stat.read_text().rsplit(")", 1)[1].split()
        except OSError:
            continue
        if int(fields[3]) == session:
            total += int(fields[21]) * page
    return total / 1024.0 ** 3


# Only the variables given to make reach the flows, not its options such as
# -i, which would let a failed step pass.
def flow_environment():
    environment = dict(os.environ)
    flags = environment.pop("MAKEFLAGS", "")
    environment.pop("MFLAGS", None)
    if " -- " in f" {flags} ":
        variables = f" {flags} ".split(" -- ", 1)[1].strip()
        if variables:
            environment["MAKEFLAGS"] = "-- " + variables
    return environment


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
        self.lock = None

    @property
    def place_gb(self):
        return max(PLACE_MIN_GB, PLACE_SHARE * self.memory_gb)

    @property
    def reports(self):
        return self.work / "reports" / PLATFORM / self.name / VARIANT

    @property
    def logs(self):
        return self.work / "logs" / PLATFORM / self.name / VARIANT


def flow_command(flow_home, partition, threads, *targets):
    return ["make", "--no-print-directory", "-f", f"{flow_home}/Makefile",
            f"DESIGN_CONFIG={CONFIG}", f"UNIT={partition.name}",
            f"WORK_HOME={partition.work}", f"NUM_CORES={threads}", *targets]


def memory_gb(name, environment):
    command = ["make", "--no-print-directory", "-s", "-f", str(CONFIG), f"UNIT={name}",
               "--eval", "pnr-memory: ; @echo $(PNR_MEMORY_GB)", "pnr-memory"]
    result = subprocess.run(command, capture_output=True, text=True, env=environment)
    lines = result.stdout.strip().splitlines()
    text = lines[-1] if lines else ""
    try:
        value = float(text)
    except ValueError:
        value = 0.0
    if result.returncode != 0 or value <= 0.0:
        raise SystemExit(f"error: {name}: no PNR_MEMORY_GB in {UNITS / (name + '.mk')}"
                         f" ({result.stderr.strip() or text!r})")
    return value


# Every input of a layout, so that a layout left by other RTL or settings is
# removed instead of resumed
def settings_stamp(partition, environment, flow_home):
    digest = hashlib.sha256()
    files = sorted(PNR_HOME.glob("*.mk")) + sorted(PNR_HOME.glob("*.sdc")) \
        + sorted(PNR_HOME.glob("*.tcl")) + sorted(UNITS.iterdir()) \
        + sorted(path for path in (REPO_HOME / "rtl").rglob("*") if path.is_file())
    for path in files:
        digest.update(str(path.relative_to(REPO_HOME)).encode())
        digest.update(path.read_bytes())
    words = shlex.split(environment.get("MAKEFLAGS", "").removeprefix("-- "))
    digest.update(" ".join(sorted(word for word in words
                                  if word.split("=", 1)[0] not in RUN_VARIABLES)).encode())
    digest.update(flow_home.encode())
    return digest.hexdigest()


def prepare(partition, environment, flow_home):
    lock_path = partition.work.parent / f"{partition.name}.lock"
    lock_path.parent.mkdir(parents=True, exist_ok=True)
    partition.lock = open(lock_path, "w")
    try:
        fcntl.flock(partition.lock, fcntl.LOCK_EX | fcntl.LOCK_NB)
    except OSError:
        raise SystemExit(f"error: {partition.work} is in use by another layout run")

    stamp = settings_stamp(partition, environment, flow_home)
    stamp_path = partition.work / "settings.sha256"
    if partition.work.exists():
        old = stamp_path.read_text().strip() if stamp_path.is_file() else ""
        if old != stamp:
            print(f"{partition.name}: removing a layout of other RTL or settings", flush=True)
            shutil.rmtree(partition.work)
    partition.work.mkdir(parents=True, exist_ok=True)
    stamp_path.write_text(stamp + "\n")


# ----------------------------------------------------------------------------
# Phases
# ----------------------------------------------------------------------------
def start(partition, flow_home, environment, threads, reserved):
    log = partition.work / "flow.log"
    corners_log = partition.work / "corners.log"
    if partition.state == "place":
        script = (f"{shlex.join(flow_command(flow_home, partition, threads, 'grt'))} "
                  f">> {shlex.quote(str(log))} 2>&1 || exit {FLOW_FAILED}")
    else:
        for stale in (partition.reports / "6_corners.rpt", partition.logs / "6_corners.log",
                      corners_log):
            stale.unlink(missing_ok=True)
        corners = flow_command(flow_home, partition, threads, "run",
                               f"RUN_SCRIPT={PNR_HOME / 'corners.tcl'}",
                               "RUN_LOG_NAME_STEM=6_corners")
        script = (f"{shlex.join(flow_command(flow_home, partition, threads))} "
                  f">> {shlex.quote(str(log))} 2>&1 || exit {FLOW_FAILED}; "
                  f"{shlex.join(corners)} > {shlex.quote(str(corners_log))} 2>&1 "
                  f"|| exit {CORNERS_FAILED}")
    # The lock goes with the flow, so that it holds while the flow runs on.
    partition.process = subprocess.Popen(["sh", "-c", script], start_new_session=True,
                                         env=environment, pass_fds=[partition.lock.fileno()])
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
        log = partition.work / ("corners.log" if status == CORNERS_FAILED else "flow.log")
        tail = log.read_text(errors="replace").splitlines()[-20:] if log.exists() else []
        print("\n".join(tail), flush=True)
    print(f"{time.strftime('%H:%M:%S')} {partition.name}: {phase} "
          f"{'passed' if status == 0 else 'failed'} after {minutes:.0f} min", flush=True)
    partition.process = None
    partition.reserved = 0.0
    partition.threads = 0


# Memory still to come is a running phase's reservation less what it holds
# now, and it is kept out of what the machine shows as available.
def schedule(partitions, flow_home, environment, cores, budget):
    running = [p for p in partitions if p.process is not None]
    used = sum(p.reserved for p in running)
    threads = sum(p.threads for p in running)
    coming = sum(max(0.0, p.reserved - session_gb(p.process.pid)) for p in running)
    headroom = meminfo_gb("MemAvailable") - coming
    routes = [p for p in partitions if p.state == "route" and p.process is None]
    places = [p for p in partitions if p.state == "place" and p.process is None]

    # routing first, largest first, then placements in the rest
    for partition in routes + places:
        if partition.state == "route":
            need = min(partition.memory_gb, budget)
            count = cores if partition.memory_gb >= LARGE_GB else max(1, min(4, cores))
        else:
            need = min(partition.place_gb, budget)
            count = PLACE_THREADS
            if threads + count > 2 * cores:
                break
        if used + need > budget or need > headroom:
            continue
        start(partition, flow_home, environment, count, need)
        used += need
        threads += count
        headroom -= need


# With nothing of its own running, the run waits a while for other work to
# free memory and then fails.
def run(partitions, flow_home, environment, cores, budget):
    idle_since = None
    while any(p.state in ("place", "route") for p in partitions):
        for partition in partitions:
            if partition.process is not None and partition.process.poll() is not None:
                finish(partition)
        schedule(partitions, flow_home, environment, cores, budget)
        if any(p.process is not None for p in partitions):
            idle_since = None
        elif any(p.state in ("place", "route") for p in partitions):
            idle_since = idle_since or time.monotonic()
            if time.monotonic() - idle_since > MEMORY_WAIT_SECONDS:
                waiting = [p.name for p in partitions if p.state in ("place", "route")]
                print(f"error: not enough free memory to start {', '.join(waiting)}"
                      f" ({meminfo_gb('MemAvailable'):.1f} GB available)", file=sys.stderr)
                return 1
        time.sleep(POLL_SECONDS)
    return 0


def stop(partitions):
    for number in STOP_SIGNALS:
        signal.signal(number, signal.SIG_IGN)
    running = [p for p in partitions if p.process is not None and p.process.poll() is None]
    for partition in running:
        os.killpg(partition.process.pid, signal.SIGTERM)
    deadline = time.monotonic() + STOP_SECONDS
    for partition in running:
        try:
            partition.process.wait(max(0.0, deadline - time.monotonic()))
        except subprocess.TimeoutExpired:
            os.killpg(partition.process.pid, signal.SIGKILL)
            partition.process.wait()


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
    environment = flow_environment()
    budget = args.budget_gb or BUDGET_SHARE * meminfo_gb("MemTotal")
    for number in STOP_SIGNALS:
        signal.signal(number, lambda number, frame: sys.exit(128 + number))

    # largest first, since the largest partitions take longest
    partitions = [Partition(name, (args.build / name).resolve(), memory_gb(name, environment))
                  for name in args.units]
    partitions.sort(key=lambda p: -p.memory_gb)
    for partition in partitions:
        prepare(partition, environment, flow_home)
    print(f"{len(partitions)} partitions, {args.cores} cores, {budget:.1f} GB", flush=True)

    try:
        status = run(partitions, flow_home, environment, args.cores, budget)
    finally:
        stop(partitions)
    if status:
        return status

    # a partition whose flow failed is not judged from files of an earlier run
    failed = [p.name for p in partitions if p.state != "done"]
    done = [str(args.build / p.name) for p in partitions if p.state == "done"]
    report = subprocess.run([sys.executable, str(PNR_HOME / "report.py")] + done) \
        if done else subprocess.CompletedProcess([], 1)
    for name in failed:
        print(f"error: {name}: the flow failed, so it is not judged", file=sys.stderr)
    return 1 if failed or report.returncode != 0 else 0


if __name__ == "__main__":
    sys.exit(main())

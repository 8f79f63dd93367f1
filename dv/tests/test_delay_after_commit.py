# ============================================================================
# test_delay_after_commit.py : DELAY writes right after a commit
# ============================================================================
import time
from collections import defaultdict
from copy import copy
from dataclasses import dataclass, field
from typing import Dict, List, Optional

import cocotb
import numpy as np
import pytest

import sim
from model.frames import FrameType, Mode
from model.lanepath import SetupWrite
from tb.cases import seed_of
from tb.env import Delay
from test_commit_traffic import EPOCH_MASK, FRAME_WORDS, TrafficRun
from test_registers import (ARMED, BX_SYNCED, IRQ_BCR_ERROR, MAIN_TO_HEADER, PHASES, SHADOW_FREE,
                            started)
from test_setup_traffic import compare_frames
from test_silent_frames import sent_crossing

MODULE      = "test_delay_after_commit"
COMMIT_LEAD = 4 * PHASES
SETTLE      = 8
SWEEP       = "sweep"
POLL        = "poll"
OFFSET      = "offset"

# Writes back to back complete four cycles apart, so the four sweeps, shifted by 0 to 3
# cycles, find the first cycle in which DELAY is taken.
SWEEP_START = 7
ATTEMPT_GAP = 4

# H_LEFT step of the growing writes, by trial. A step of 0 leaves the restamp as the only
# source of the epoch of every crossing that the main and down points read again.
LEFT_STEPS = (0, 0, 1, 0, 2, 0)

ECAL_KINDS = [(SWEEP, 0), (SWEEP, 1), (SWEEP, 2), (SWEEP, 3), (POLL, 0)] \
    + [(OFFSET, crossing) for crossing in range(11)]
HCAL_KINDS = [(SWEEP, 0), (SWEEP, 1), (SWEEP, 2), (SWEEP, 3), (POLL, 0),
              (OFFSET, 1), (OFFSET, 4), (OFFSET, 7), (OFFSET, 10)]


# ----------------------------------------------------------------------------
# Trials
# ----------------------------------------------------------------------------
@dataclass
class Trial:
    """One commit followed by one DELAY write, timed from the end of the commit."""

    kind: str
    value: int
    grow: bool
    delay: Delay
    header: int = 0
    refused: List[int] = field(default_factory=list)
    free_seen: Optional[int] = None
    written: Optional[int] = None

    @property
    def label(self) -> str:
        direction = "up" if self.grow else "down"
        return f"{self.kind} {self.value}, delays {direction} to {self.delay}"


def far_delay(near: Delay, index: int, rng: np.random.Generator) -> Delay:
    """ALIGN near 31 and H_DOWN just below it, so both points read back past the commit."""
    h_left = near.h_left + LEFT_STEPS[index % len(LEFT_STEPS)]
    align = 31 - int(rng.integers(0, 4))
    h_down = max(h_left, align - 1 - int(rng.integers(0, 3)))
    return Delay(h_left, h_down, align, near.phase)


def changed_bank(run: TrafficRun):
    """Two random changes and four new output lane IDs, so every frame names its bank."""
    bank = run.mutate(run.banks[-1])
    bank.out_lane_id = [int((value + 1 + run.rng.integers(0, 31)) % 32)
                        for value in run.banks[-1].out_lane_id]
    return bank


# ----------------------------------------------------------------------------
# Commit with refused writes
# ----------------------------------------------------------------------------
async def commit_with_refusals(run: TrafficRun, trial: Trial):
    """Commit a new bank, with the trial's DELAY refused while armed and while in use."""
    bench, env, regs = run.bench, run.env, run.regs
    kept = env.delay.pack()
    bank = changed_bank(run)
    await run.write_shadow(bank)
    crossing = bench.crossing_ahead(COMMIT_LEAD)
    await run.arm(crossing, bank)
    fire = bench.fire_cycle(crossing)
    trial.header = bench.maxima_header(crossing)

    access = await bench.put(regs.REG_DELAY, trial.delay.pack(), error=True,
                             what="DELAY while armed")
    if access.last >= fire:
        raise AssertionError(f"DELAY probe completed in cycle {access.last}, the commit fires "
                             f"in cycle {fire}")
    trial.refused.append(access.last)

    await env.until(fire + 1)
    access = await bench.put(regs.REG_DELAY, trial.delay.pack(), error=True,
                             what="DELAY while the old bank is in use")
    trial.refused.append(access.last)
    await bench.expect(regs.REG_DELAY, kept, what="after refused DELAY writes")
    if env.cycle + 2 >= trial.header - SWEEP_START:
        raise AssertionError(f"the in-use window closed in cycle {trial.header} before the "
                             f"probes completed")


# ----------------------------------------------------------------------------
# Accepted write
# ----------------------------------------------------------------------------
def accept(run: TrafficRun, trial: Trial, cycle: int):
    delay = trial.delay
    run.setup_writes.append(SetupWrite(cycle, delay=(delay.h_left, delay.h_down, delay.align,
                                                     delay.phase)))
    run.env.follow_delay(delay)
    trial.written = cycle


async def sweep_write(run: TrafficRun, trial: Trial):
    """Writes back to back from just before the first maxima header of the new epoch.

    A write must be refused before that header and taken once the frame has been sent.
    """
    bench, regs = run.bench, run.regs
    free = trial.header + FRAME_WORDS
    completes = trial.header - SWEEP_START + trial.value
    limit = free + bench.free_wait()
    while completes < limit:
        access = await bench.write(regs.REG_DELAY, trial.delay.pack(), setup=completes - 2)
        if not access.error:
            bench.check(access.last >= trial.header,
                        f"{trial.label}: taken in cycle {access.last}, before the first maxima "
                        f"header of the new epoch in cycle {trial.header}")
            accept(run, trial, access.last)
            return
        bench.check(access.last < free,
                    f"{trial.label}: refused in cycle {access.last}, after the first maxima "
                    f"frame of the new epoch was sent in cycles {trial.header} to {free - 1}")
        trial.refused.append(access.last)
        completes = access.last + ATTEMPT_GAP
    raise AssertionError(f"{trial.label}: every DELAY write refused up to cycle {limit}")


async def polled_write(run: TrafficRun, trial: Trial):
    """DELAY written once STATUS shows the bank free, at once or whole crossings later."""
    bench, env, regs = run.bench, run.env, run.regs
    seen = await bench.wait_status(SHADOW_FREE | ARMED, SHADOW_FREE, bench.free_wait(),
                                   f"{trial.label}: shadow bank free")
    if seen is None:
        raise AssertionError(f"{trial.label}: the shadow bank never came free")
    trial.free_seen = seen.first
    setup = None
    if trial.kind == OFFSET:
        extra = int(run.rng.integers(0, PHASES))
        setup = max(env.cycle + 1, seen.first + PHASES * trial.value + extra - 2)
    access = await bench.write(regs.REG_DELAY, trial.delay.pack(), setup=setup)
    if access.error:
        bench.note(f"{trial.label}: refused in cycle {access.last}, STATUS showed the shadow "
                   f"bank free in cycle {seen.first}")
        return
    accept(run, trial, access.last)


async def run_trial(run: TrafficRun, trial: Trial):
    await commit_with_refusals(run, trial)
    if trial.kind == SWEEP:
        await sweep_write(run, trial)
    else:
        await polled_write(run, trial)
    refused = ", ".join(str(cycle - trial.header) for cycle in trial.refused)
    written = trial.written - trial.header if trial.written is not None else None
    polled = f", STATUS free at {trial.free_seen - trial.header}" if trial.free_seen else ""
    run.env.dut._log.info(f"{trial.label}: refused at {refused}{polled}, taken at {written}, "
                          f"cycles from the first maxima header of the new epoch")


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
def compared_window(run: TrafficRun) -> tuple:
    env = run.env
    settle = env.moves[0] + run.delay.phase + MAIN_TO_HEADER + 2 * PHASES
    return settle, env.cycle - FRAME_WORDS


def classify(run: TrafficRun) -> Dict[str, List[str]]:
    """Frames that differ from the model, by the bank that explains them.

    A frame whose words equal those computed under another bank with the epoch it reports
    was computed wholly under that bank. One that no bank of its epoch explains is mixed.
    """
    result, model = run.result, run.model
    first, last = compared_window(run)
    received = [{item.cycle: item for item in monitor.frames} for monitor in run.env.monitors]
    kinds = defaultdict(list)
    for lane, lane_frames in enumerate(result.frames):
        for frame in lane_frames:
            cycle = frame.header_cycle + run.origin
            item = received[lane].get(cycle)
            if not first <= cycle <= last or item is None or item.words == frame.words:
                continue
            rel = frame.release
            count = result.counts[(rel.point, rel.check_cycle)]
            epoch = item.words[0] & EPOCH_MASK
            text = (f"lane {lane}, cycle {cycle}: BX {frame.bx} read at the {rel.point} point "
                    f"reports epoch {epoch}, model {frame.epoch}")
            if epoch == frame.epoch:
                kinds["other"].append(text)
                continue
            others = [other for other in range(count - 2, count + 3)
                      if 0 <= other < len(run.banks) and other & EPOCH_MASK == epoch]
            whole = [other for other in others
                     if any(under.lane == lane and under.words == item.words
                            for under in model.frames_under(result, rel.point,
                                                            rel.check_cycle, other))]
            if whole:
                kinds["whole"].append(f"{text}, computed under commit count {whole[0]}")
            else:
                kinds["mixed"].append(f"{text}, no bank of that epoch gives its words")
    return kinds


def split_crossings(run: TrafficRun) -> tuple:
    """Crossings whose frames report more than one epoch, and back reads sent clean.

    A point reads a crossing back when a raising DELAY write takes it to a crossing at or
    before one it has passed, either again or for the first time after a lowering write
    skipped it. Such a read takes the epoch active at the write (section 5.4), so its
    crossing is left out of the epoch check. It falls within the 32 degraded crossings of
    the write and must be flagged. Returns (crossings checked, back read, problems).
    """
    first, last = compared_window(run)
    epochs = defaultdict(dict)
    back = set()
    problems = []
    for lane, monitor in enumerate(run.env.monitors):
        reached = None
        for item in monitor.frames:
            if not item.crc_ok or not first <= item.cycle <= last:
                continue
            frame = item.frame
            crossing = sent_crossing(run, frame.bx, item.cycle)
            if crossing is None:
                problems.append(f"lane {lane}, cycle {item.cycle}: BX {frame.bx} was not sent")
                continue
            if reached is not None and crossing <= reached:
                back.add(crossing)
                if not frame.degraded and frame.ftype != FrameType.IDLE:
                    problems.append(f"lane {lane}, cycle {item.cycle}: crossing {crossing} "
                                    f"(BX {frame.bx}) read back and sent clean")
            else:
                reached = crossing
            epochs[crossing].setdefault(lane, frame.epoch)

    checked = 0
    for crossing in sorted(set(epochs) - back):
        checked += 1
        if len(set(epochs[crossing].values())) > 1:
            problems.append(f"crossing {crossing}: epochs {epochs[crossing]} by output lane")
    return checked, len(back), problems


def restamp_reads(run: TrafficRun) -> tuple:
    """Reads whose epoch the model gives differently without the restamp, per DELAY write.

    Returns the count per write cycle and the frames of those reads compared equal.
    """
    result = run.result
    plain = copy(result.timeline)
    plain.delay_writes = []
    without, _ = run.model._epochs(plain)
    writes = sorted(result.timeline.delay_writes)
    per_write = {write: 0 for write in writes}
    reads = set()
    for (point, check_cycle), count in result.counts.items():
        if without[point].get(check_cycle) == count:
            continue
        earlier = [write for write in writes if write < check_cycle]
        if earlier:
            per_write[earlier[-1]] += 1
            reads.add((point, check_cycle))

    first, last = compared_window(run)
    received = [{item.cycle: item.words for item in monitor.frames}
                for monitor in run.env.monitors]
    equal = 0
    for lane, lane_frames in enumerate(result.frames):
        for frame in lane_frames:
            rel = frame.release
            cycle = frame.header_cycle + run.origin
            if (rel.point, rel.check_cycle) in reads and first <= cycle <= last:
                equal += received[lane].get(cycle) == frame.words
    return per_write, equal


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
async def restamp_run(dut, name: str, mode: int, kinds):
    """Pairs of trials, one raising the delays from the start values and one lowering them back.

    The partner of trial ``i`` takes the kind of trial ``i + len(kinds) / 2``.
    """
    started_at = time.monotonic()
    bench = await started(dut)
    seed = seed_of(MODULE, name)
    rng = np.random.default_rng(seed)
    orbit = int(rng.integers(150, 400))
    run = TrafficRun(bench, mode, seed, orbit, int(rng.integers(0, orbit)))
    await run.start()
    env, regs = run.env, run.regs
    near = run.delay
    await bench.wait_status(SHADOW_FREE | ARMED, SHADOW_FREE, bench.free_wait(),
                            "first commit")

    trials = []
    for index, (kind, value) in enumerate(kinds):
        partner = kinds[(index + len(kinds) // 2) % len(kinds)]
        for trial in (Trial(kind, value, True, far_delay(near, index, rng)),
                      Trial(*partner, False, near)):
            await run_trial(run, trial)
            trials.append(trial)

    await env.cycles(PHASES * (env.delay.align + SETTLE))
    await run.finish()
    await bench.expect(regs.REG_BCR_ERRORS, 0, what="DELAY writes are no BCR errors")
    await bench.expect(regs.REG_IRQ_STATUS, 0, mask=IRQ_BCR_ERROR, what="no BCR_ERROR event")
    await bench.expect(regs.REG_STATUS, BX_SYNCED, mask=BX_SYNCED, what="still synchronized")
    run.run_model()

    # every frame against the model
    problems = compare_frames(run)
    for text in problems[:12] + problems[12:][-1:]:
        bench.note(f"{name}: {text}")
    for cycle, text in env.monitor_errors()[:12]:
        bench.note(f"monitor, cycle {cycle}: {text}")

    # no crossing under mixed settings
    kinds_seen = classify(run)
    for kind in ("mixed", "whole", "other"):
        for text in kinds_seen[kind][:6]:
            bench.note(f"{name}, {kind}: {text}")
    checked, back, split = split_crossings(run)
    for text in split[:8]:
        bench.note(f"{name}: {text}")
    bench.check(checked > 0, f"{name}: no crossing checked for split epochs")

    # every commit fired and every trial wrote its DELAY
    bench.check(len(run.result.commit_cycles) == len(run.commits),
                f"the model fired {len(run.result.commit_cycles)} of {len(run.commits)} commits")
    bench.check(all(trial.written is not None for trial in trials),
                f"{sum(trial.written is None for trial in trials)} trials without a DELAY write")

    # the restamp decides reads after every raising write that keeps H_LEFT
    per_write, equal = restamp_reads(run)
    fewest = None
    for trial in trials:
        if trial.grow and trial.delay.h_left == near.h_left and trial.written is not None:
            reads = per_write.get(trial.written - run.origin, 0)
            bench.check(reads > 0, f"{trial.label}: no read depends on the restamp")
            fewest = reads if fewest is None else min(fewest, reads)
    stale = sum(per_write.values())
    bench.check(equal > 0, f"{name}: no frame of a read that depends on the restamp compared")

    sweeps = [trial.written - trial.header for trial in trials
              if trial.kind == SWEEP and trial.written is not None]
    first, last = compared_window(run)
    compared = sum(1 for lane_frames in run.result.frames for frame in lane_frames
                   if first <= frame.header_cycle + run.origin <= last)
    env.dut._log.info(
        f"{name}: {len(trials)} trials, {len(run.commits)} commits, near {near}, "
        f"{sum(len(trial.refused) for trial in trials)} DELAY writes refused, first taken "
        f"{sorted(sweeps)} cycles after the maxima header of the new epoch, {compared} frames "
        f"compared, {stale} reads depend on the restamp (at least {fewest} after each raising "
        f"write that keeps H_LEFT, {equal} of their frames equal the model), {checked} crossings "
        f"checked for split epochs and {back} read back, {len(kinds_seen['mixed'])} mixed, "
        f"{len(kinds_seen['whole'])} under another bank, {len(kinds_seen['other'])} other "
        f"differences, {time.monotonic() - started_at:.1f} s")
    bench.finish()


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def restamp_ecal(dut):
    """ECAL showers, DELAY raised and lowered in the first crossings after each commit."""
    await restamp_run(dut, "restamp_ecal", Mode.ECAL, ECAL_KINDS)


@cocotb.test()
async def restamp_hcal(dut):
    """HCAL showers, DELAY raised and lowered in the first crossings after each commit."""
    await restamp_run(dut, "restamp_hcal", Mode.HCAL, HCAL_KINDS)


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [
    "restamp_ecal",
    "restamp_hcal",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_delay_after_commit(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

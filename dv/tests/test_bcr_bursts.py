# ============================================================================
# test_bcr_bursts.py : runs of BCRs a few cycles apart under traffic
# ============================================================================
import random
from typing import List

import cocotb
import pytest

import sim
from model.lanepath import BCR_EFFECT, NUM_LANES, PHASES
from tb.cases import seed_of
from test_lane_path import (LanePath, clean_run, delays_for, random_plan, restart_flags,
                            restart_skip, schedule_starts, with_align)

ORBIT      = 64
BCR_OFFSET = 5
WINDOW     = 32
SPACING    = 48
TAIL       = 45
BURSTS     = [
    ["error", "error", "error"],
    ["correct", "error", "error"],
    ["error", "error", "error", "error", "error"],
    ["correct", "error", "error", "error"],
    ["error", "error", "error", "error"],
]


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
def natural_cycle(run: LanePath, after: int) -> int:
    """First cycle after ``after`` whose BCR acts at phase 0 of BX ID BCR_OFFSET."""
    timeline = run.env.timeline
    crossing = timeline.locate(after + BCR_EFFECT)[0] + 1
    while timeline.bx(crossing) != BCR_OFFSET:
        crossing += 1
    return timeline.start(crossing) - BCR_EFFECT


async def burst(run: LanePath, kinds: List[str], rng: random.Random) -> int:
    """One run of BCRs, 2 to 7 cycles apart. Returns the number of BCR errors made.

    A correct BCR can only open a run, because every BCR error sets the BX ID
    to BCR_OFFSET and the next correct one is an orbit away.
    """
    env = run.env
    cycle = env.cycle + PHASES + rng.randrange(PHASES)
    if kinds[0] == "correct":
        cycle = natural_cycle(run, env.cycle + 2)
    errors = 0

    for kind in kinds:
        if kind == "error":
            while not env.moves_timeline(cycle):
                cycle += 1
            errors += 1
        else:
            assert not env.moves_timeline(cycle), f"BCR in cycle {cycle} would move the timeline"
        await run.bcr(cycle)
        cycle += rng.randrange(2, 8)
    return errors


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
def window_errors(run: LanePath, last_errors: List[int]) -> List[str]:
    """Section 5.1 window after the last BCR error of each run, and clean crossings after it."""
    timeline = run.result.timeline
    errors = []
    if len(last_errors) != len(BURSTS):
        errors.append(f"{len(last_errors)} runs end in a BCR error, {len(BURSTS)} were made")
    missing = {"main", "left", "down"} - set(run.result.releases)
    if missing:
        errors.append(f"no model releases at the {sorted(missing)} points")
    for error in last_errors:
        starts = schedule_starts(timeline, error)
        if len(starts) < WINDOW + 8:
            errors.append(f"BCR error in model cycle {error}: the run ends too early")
            continue
        if starts[0] >= error + BCR_EFFECT + PHASES:
            errors.append(f"BCR error in model cycle {error}: first offset 0 in {starts[0]}")
        for point, releases in run.result.releases.items():
            inside = [rel for rel in releases if starts[0] <= rel.check_cycle < starts[WINDOW]]
            if len(inside) != WINDOW or not all(rel.degraded for rel in inside):
                errors.append(f"{point} point: {sum(rel.degraded for rel in inside)} of "
                              f"{len(inside)} crossings degraded after the BCR error in model "
                              f"cycle {error}")
        after = [rel for rel in run.result.releases["main"]
                 if starts[WINDOW] <= rel.check_cycle < starts[WINDOW + 8]]
        if not after or any(rel.degraded for rel in after):
            errors.append(f"main point: crossings after the window of model cycle {error} "
                          "are degraded or missing")
    return errors


# ----------------------------------------------------------------------------
# Test
# ----------------------------------------------------------------------------
@cocotb.test()
async def bcr_bursts(dut):
    """Runs of three to five BCRs, a correct one opening some of them, with lanes busy."""
    seed = seed_of("test_bcr_bursts", "bcr_bursts")
    rng = random.Random(seed)
    plan = random_plan(seed, orbit=ORBIT, bcr_offset=BCR_OFFSET)
    plan.latencies = [random.Random(seed + lane).randrange(0, 30) for lane in range(NUM_LANES)]
    plan.delay = delays_for(plan.latencies, plan.remap, rng.randrange(6, PHASES))
    with_align(plan, 6)
    run = await clean_run(dut, plan)
    env = run.env

    # runs of BCRs, each after the window of the one before
    made = 0
    await run.crossings(20)
    for kinds in BURSTS:
        made += await burst(run, kinds, rng)
        await run.crossings(SPACING)
    await env.until(run.bcr_cycles[-1] + PHASES * TAIL)
    await run.finish()

    # model, with the frames cut by each restart left out
    run.run_model()
    timeline = run.result.timeline
    assert len(timeline.bcr_errors) == made, (timeline.bcr_errors, made)
    first_zero = {error: schedule_starts(timeline, error)[0] for error in timeline.bcr_errors}
    for error in timeline.bcr_errors:
        run.skip_windows.append(restart_skip(timeline, error))

    # at least one error whose offset 0 a later BCR of its run put off
    stretched = [error for error in timeline.bcr_errors
                 if first_zero[error] >= error + BCR_EFFECT + PHASES]
    dut._log.info(f"release phase {plan.delay.phase}, {made} BCR errors, {len(stretched)} "
                  "with the first offset 0 put off by a later BCR")
    errors = [] if stretched else ["no BCR error had its first offset 0 put off"]

    model_bcrs = [run.model_cycle(cycle) for cycle in run.bcr_cycles[1:]]
    last_errors = [error for error in timeline.bcr_errors
                   if not any(error < bcr <= error + PHASES for bcr in model_bcrs)]
    errors += run.compare() + run.check_counters() + restart_flags(run, timeline.jumps)
    errors += window_errors(run, last_errors)
    dut._log.info(f"frames compared with the model per output lane: {run.compared}")
    assert not errors, "\n".join(errors[:12])


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
@pytest.mark.parametrize("testcase", ["bcr_bursts"])
def test_bcr_bursts(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

# ============================================================================
# test_bcr_pairs.py : two BCR errors 1 to 9 cycles apart
# ============================================================================
import random
from typing import Dict, List, Optional, Tuple

import cocotb
import pytest

import sim
from model.chip import OUT_HALO_DOWN, OUT_HALO_LEFT, RESTART_HALO_LAST, RESTART_MAIN_LAST
from model.frames import FRAME_WORDS, Mode
from model.lanepath import BCR_EFFECT, PHASES
from tb.cases import seed_of
from test_cut_crossing_header import cut_plan
from test_hcal_lut_bcr import PhaseMoveRun, shadow_free
from test_lane_path import at_cycle, restart_flags

MODULE         = "test_bcr_pairs"
MODE_NAMES     = {Mode.ECAL: "ecal", Mode.HCAL: "hcal", Mode.SELECTOR: "selector"}
RELEASE_PHASES = (1, 0)
GAPS           = range(1, PHASES)
OFFSET_LEAD    = 20
SPACING        = 8 * PHASES
LEAST_AFTER    = 2


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
async def bcr_pair(run: PhaseMoveRun, phase: int, gap: int,
                   rng: random.Random) -> Tuple[int, int, bool]:
    """A new BCR_OFFSET, then a BCR in timer ``phase`` and another ``gap`` cycles later.

    Both move the timeline. Returns the cycles of the two pulses and whether the
    crossings held before them are read again after them.
    """
    env = run.env
    first = env.cycle + OFFSET_LEAD + 4
    while env.timeline.locate(first)[1] != phase:
        first += 1
    await at_cycle(env, first - OFFSET_LEAD)

    # Each pulse starts a crossing of its own, so a BCR_OFFSET one above the BX ID
    # that follows keeps the BX ID and the sequence number in step after the pair,
    # and the read points still find the crossings held before it. After an even
    # gap the pair jumps to a random BX ID instead, and the held crossings are lost.
    # A BCR in phase 7 onto the BX ID that follows would keep the timeline, so
    # neither choice takes it.
    crossing, _ = env.timeline.locate(first + BCR_EFFECT - 1)
    following = (env.timeline.bx(crossing) + 1) % env.timeline.orbit
    kept = gap % 2 == 1
    offset = (following + 1) % env.timeline.orbit
    while not kept and offset in (following, (following + 1) % env.timeline.orbit):
        offset = rng.randrange(env.timeline.orbit)
    await env.set_orbit(offset=offset)
    run.offset_writes.append((env.cycle, offset))
    assert env.cycle + 2 < first, "BCR_OFFSET written too late"

    await run.bcr(first)
    second = await run.bcr(None if gap == 1 else first + gap)
    assert second == first + gap, f"second BCR in cycle {second}, due {first + gap}"
    assert env.moves[-2:] == [first, second], f"BCRs {first} and {second} did not both move"
    return first, second, kept


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
def window_end(lane: int, second: int) -> int:
    """Last header cycle of the restart window that the second pulse opens on ``lane``."""
    halo = lane in (OUT_HALO_LEFT, OUT_HALO_DOWN)
    return second + (RESTART_HALO_LAST if halo else RESTART_MAIN_LAST)


def compare_after_windows(run: PhaseMoveRun, pairs: List[Tuple[int, int, bool]],
                          start: int) -> Tuple[List[str], Dict[int, List[int]]]:
    """Every model frame whose header leaves outside the pairs' windows, against the pins.

    A window runs from the first frame in flight when the first restart acts
    to the end of the second pulse's window of section 5.1 on that lane. The
    maxima frames compared after each pair, and those with a payload other than
    zero, are counted. Returns the differences and the two counts per pair.
    """
    result = run.result
    modelled = [(run.model_cycle(first), run.model_cycle(second)) for first, second, _ in pairs]
    end = len(result.timeline.phase) - FRAME_WORDS
    errors = []
    after = {index: [0, 0] for index in range(len(pairs))}

    for lane, lane_frames in enumerate(result.frames):
        spans = [(first + BCR_EFFECT - FRAME_WORDS, window_end(lane, second))
                 for first, second in modelled]
        problems, count = [], 0
        for frame in lane_frames:
            header = frame.header_cycle
            if frame.release.check_cycle < start or header > end:
                continue
            if any(begin <= header <= last for begin, last in spans):
                continue
            count += 1
            seen, present = run.out_words(lane, header)
            if not all(present):
                problems.append(f"cycle {run.env_cycle(header)} (BX {frame.bx}): "
                                f"out_valid {present}")
            elif seen != frame.words:
                problems.append(run._diff(frame, seen))
            if lane == 0:
                for index, (_, last) in enumerate(spans):
                    following = spans[index + 1][0] if index + 1 < len(spans) else end
                    if last < header < following:
                        after[index][0] += 1
                        after[index][1] += any(frame.words[1:9])
        run.compared[lane] = count
        if not count:
            errors.append(f"lane {lane}: no frame compared")
        if problems:
            errors.append(f"lane {lane}: {len(problems)} of {count} frames differ: "
                          + "; ".join(problems[:3]))
    return errors, after


# ----------------------------------------------------------------------------
# Test body
# ----------------------------------------------------------------------------
async def pair_sweep(dut, mode: int, release_phase: int,
                     previous: Optional[PhaseMoveRun]) -> Tuple[PhaseMoveRun, List[str]]:
    """Every first phase and gap at one RELEASE_PHASE, the pairs back to back.

    Returns the run and its errors.
    """
    name = MODE_NAMES[mode]
    seed = seed_of(MODULE, f"pairs_{name}") + release_phase
    rng = random.Random(seed)
    plan = cut_plan(seed, mode, release_phase)
    run = PhaseMoveRun(dut, plan, previous.env if previous else None)
    await run.start_after(previous)
    await run.sync()
    await shadow_free(run)
    env = run.env

    # pairs from the first crossing read under the committed bank
    first_clean = env.cycle + PHASES * (plan.delay.align + 2)
    await env.until(first_clean)
    pairs = []
    for phase in range(PHASES):
        for gap in GAPS:
            pairs.append(await bcr_pair(run, phase, gap, rng))
            await env.until(pairs[-1][1] + SPACING)
    await env.cycles(PHASES * 4)
    await run.finish()
    run.run_model()

    timeline = run.result.timeline
    modelled = [run.model_cycle(pulse) for first, second, _ in pairs for pulse in (first, second)]
    errors = []
    if timeline.jumps[-len(modelled):] != modelled:
        errors.append(f"model restarts {timeline.jumps[-len(modelled):][:6]}, pulses "
                      f"{modelled[:6]}")
    start = run.model_cycle(first_clean)
    compared, after = compare_after_windows(run, pairs, start)
    errors += compared + run.check_counters() + restart_flags(run, timeline.jumps)
    few = [pairs[index] for index, (count, _) in after.items() if count < LEAST_AFTER]
    if few:
        errors.append(f"{len(few)} pairs are followed by fewer than {LEAST_AFTER} compared "
                      f"maxima frames, first at {few[0]}")
    empty = [pairs[index] for index, (_, loaded) in after.items()
             if pairs[index][2] and not loaded]
    if empty:
        errors.append(f"{len(empty)} pairs that keep the BX ID are followed by no compared "
                      f"maxima frame with a payload, first at {empty[0]}")
    loaded = sum(count for _, count in after.values())
    dut._log.info(f"{name}, RELEASE_PHASE {release_phase}: {len(pairs)} pairs, frames "
                  f"compared per output lane {run.compared}, {loaded} maxima frames with a "
                  f"payload right after a pair, {len(errors)} errors")
    return run, [f"RELEASE_PHASE {release_phase}: {error}" for error in errors]


async def pairs_in_mode(dut, mode: int):
    previous, errors = None, []
    for release_phase in RELEASE_PHASES:
        previous, found = await pair_sweep(dut, mode, release_phase, previous)
        errors += found
    assert not errors, "\n".join(errors[:12])


def _case(mode: int):
    async def case(dut):
        await pairs_in_mode(dut, mode)

    case.__name__ = case.__qualname__ = f"pairs_{MODE_NAMES[mode]}"
    case.__doc__ = (f"{MODE_NAMES[mode].upper()} mode, two BCR errors 1 to 9 cycles apart from "
                    "every phase, at RELEASE_PHASE 1 and 0.")
    return cocotb.test()(case)


for _mode in MODE_NAMES:
    globals()[f"pairs_{MODE_NAMES[_mode]}"] = _case(_mode)


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [f"pairs_{name}" for name in MODE_NAMES.values()]


@pytest.mark.parametrize("testcase", TESTS)
def test_bcr_pairs(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

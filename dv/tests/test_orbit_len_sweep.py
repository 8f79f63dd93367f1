# ============================================================================
# test_orbit_len_sweep.py : ORBIT_LEN writes at every schedule offset
# ============================================================================
from typing import List, Tuple

import cocotb
import pytest

import sim
from model.chip import RESTART_FIRST
from model.frames import FRAME_WORDS, FrameType, Mode
from model.lanepath import NUM_LANES, PHASES, SetupWrite
from tb.cases import seed_of
from test_commit_traffic import TWIN_LANE, TWIN_LOGICAL, TrafficRun
from test_lane_path import delays_for
from test_registers import MAIN_TO_HEADER, started
from test_silent_frames import (at_offset, finish_quiet, judge, orbits_around, report,
                                timed_write)
from test_setup_traffic import crossings
from test_spy_timeline import judge_lanes

MODULE         = "test_orbit_len_sweep"
RELEASE_PHASES = (2, 7)
START_ORBIT    = 211
BCR_OFFSET     = 9
SPACING        = 50
WINDOW         = 32
LEAST_CLEAN    = 4

# (name, new ORBIT_LEN, lowest and highest BX ID + 1 in the cycle of the write)
WRITES = (
    ("lowered above the BX ID", 150, 20, 100),
    ("lowered below the BX ID", 97, 110, 140),
    ("raised", START_ORBIT, 20, 80),
)


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
async def sweep_run(dut, release_phase: int) -> TrafficRun:
    """ECAL traffic at a fixed release phase, read delays one crossing longer than needed,
    and no BCR after the first."""
    seed = seed_of(MODULE, "sweep") + release_phase
    bench = await started(dut, seed)
    run = TrafficRun(bench, Mode.ECAL, seed, START_ORBIT, BCR_OFFSET, natural_bcr=False)
    need = list(run.latencies)
    need[TWIN_LOGICAL] = max(need[TWIN_LOGICAL], need[TWIN_LANE])
    run.delay = delays_for(need, list(range(NUM_LANES)), release_phase, slack=1)
    await run.start()
    await crossings(run, run.delay.align + 4)
    return run


async def orbit_write(run: TrafficRun, orbit: int, offset: int, low: int, high: int,
                      lead: int) -> int:
    """ORBIT_LEN completing at schedule ``offset`` in a crossing with a BX ID from ``low`` to
    ``high - 1``, at least ``lead`` cycles ahead.

    The senders take the new length from the first BX step in cycle w + 2 or later, as the
    block does. A write in phase 9 is followed by a step with the old length.
    """
    env = run.env
    timeline = env.timeline

    def fits(cycle: int) -> bool:
        crossing, _ = timeline.locate(cycle)
        return at_offset(run, offset)(cycle) and low <= timeline.bx(crossing) < high

    completes = env.next_cycle(fits, lead)
    done = await timed_write(run, run.regs.REG_ORBIT_LEN, orbit, SetupWrite(0, orbit_len=orbit),
                             completes)
    timeline.set_orbit(orbit, timeline.locate(done + 1)[0] + 1)
    run.orbit = orbit
    return done


def clean_after(run: TrafficRun, first: int, last: int) -> List[int]:
    """BX IDs of the clean maxima frames whose header leaves from ``first`` to ``last``."""
    return [item.frame.bx for item in run.env.monitors[0].frames
            if first <= item.cycle <= last and item.crc_ok and not item.frame.degraded
            and item.frame.ftype != FrameType.IDLE]


# ----------------------------------------------------------------------------
# Test body
# ----------------------------------------------------------------------------
async def orbit_sweep(dut, release_phase: int, offset: int):
    """ORBIT_LEN lowered above the BX ID, lowered below it and raised, each write completing
    at schedule ``offset``.

    Every frame is compared with the model in both directions, degraded bit
    included, and no crossing may be repeated, reordered or skipped between clean
    frames. After each write's window of 32 degraded schedule crossings the
    crossings must leave clean again, with BX IDs below the new length.
    """
    run = await sweep_run(dut, release_phase)
    bench, env = run.bench, run.env
    history: List[Tuple[int, int]] = [(0, START_ORBIT)]
    writes = []
    for name, orbit, low, high in WRITES:
        lead = 3 if len(writes) == 0 else PHASES * SPACING
        done = await orbit_write(run, orbit, offset, low, high, lead)
        env.dut._log.info(f"ORBIT_LEN {history[-1][1]} to {orbit}, {name}, at schedule "
                          f"offset {env.schedule_offset(done)}")
        bench.check(env.schedule_offset(done) == offset,
                    f"{name}: write completed at schedule offset {env.schedule_offset(done)}")
        history.append((done, orbit))
        writes.append((name, done, orbit))
    await crossings(run, SPACING)
    await finish_quiet(run)

    # every word of every frame, flagged ones too, then the order of the clean ones
    expected = [{frame.header_cycle + run.origin: frame for frame in lane_frames}
                for lane_frames in run.result.frames]
    lane_ids = {epoch: bank.out_lane_id for epoch, bank in enumerate(run.banks)}
    tally = judge_lanes(expected, [monitor.frames for monitor in env.monitors], env.moves,
                        lane_ids, env.moves[0] + RESTART_FIRST, env.cycle - FRAME_WORDS - 1)
    for text in tally.problems[:24]:
        bench.note(f"offset {offset}: {text}")
    verdict = judge(run, orbits_around(history))

    # clean crossings again after every window, none with a BX ID past the new length
    reach = (run.delay.align + WINDOW + 2) * PHASES + MAIN_TO_HEADER
    ends = [done for _, done, _ in writes[1:]] + [env.cycle]
    for (name, done, orbit), end in zip(writes, ends):
        seen = clean_after(run, done + reach, end)
        bench.check(len(seen) >= LEAST_CLEAN,
                    f"{name}: {len(seen)} clean maxima frames between the end of the write's "
                    f"window and the next write")
        high = [bx for bx in seen if bx >= orbit]
        bench.check(not high, f"{name}: clean frames with BX IDs {high} under ORBIT_LEN {orbit}")
    env.dut._log.info(f"{tally.equal} frames equal to the model, {tally.clean} of them clean, "
                      f"{len(tally.problems)} differ")
    report(run, verdict, f"ORBIT_LEN at offset {offset}")
    bench.finish()


# ----------------------------------------------------------------------------
# Cases, one cocotb test per release phase and schedule offset
# ----------------------------------------------------------------------------
def case_name(release_phase: int, offset: int) -> str:
    return f"phase{release_phase}_offset{offset}"


def _case(release_phase: int, offset: int):
    async def case(dut):
        await orbit_sweep(dut, release_phase, offset)

    case.__name__ = case.__qualname__ = case_name(release_phase, offset)
    case.__doc__ = (f"RELEASE_PHASE {release_phase}, three ORBIT_LEN writes completing at "
                    f"schedule offset {offset}.")
    return cocotb.test()(case)


for _phase in RELEASE_PHASES:
    for _offset in range(PHASES):
        globals()[case_name(_phase, _offset)] = _case(_phase, _offset)


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [case_name(phase, offset) for phase in RELEASE_PHASES for offset in range(PHASES)]


@pytest.mark.parametrize("testcase", TESTS)
def test_orbit_len_sweep(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

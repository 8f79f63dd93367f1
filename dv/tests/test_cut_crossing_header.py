# ============================================================================
# test_cut_crossing_header.py : frames of a crossing cut by a BCR
# ============================================================================
from dataclasses import dataclass, field
from typing import List, Tuple

import cocotb
import numpy as np
import pytest

import sim
from model.chip import (OUT_CAND, OUT_HALO_DOWN, OUT_HALO_LEFT, OUT_MAXIMA, RESTART_FIRST,
                        RESTART_HALO_LAST, RESTART_MAIN_LAST)
from model.config import BankConfig
from model.frames import (FRAME_WORDS, WORD_MASK, FrameType, Header, Mode, crc16_words, is_marker,
                          output_type)
from model.lanepath import BCR_EFFECT, PHASES, consumed_lanes
from tb.cases import seed_of
from tb.env import Delay
from tb.restart import RestartRun
from test_failover import FailoverRun, failover_plan
from test_hcal import sparse_tables
from test_hcal_lut_bcr import shadow_free
from test_lane_path import MAIN_TO_HEADER, RESET_SYNC, at_cycle, delays_for
from test_silent_frames import SELECTOR_SLOTS

MODULE       = "test_cut_crossing_header"
LANE_NAMES   = {OUT_MAXIMA: "maxima", OUT_HALO_DOWN: "halo down", OUT_HALO_LEFT: "halo left",
                OUT_CAND: "candidates"}
MODE_NAMES   = {Mode.ECAL: "ecal", Mode.HCAL: "hcal", Mode.SELECTOR: "selector"}
GAPS         = range(1, PHASES)
COMMIT_LEAD  = 8
CUT_LEAD     = 6
BEFORE       = 6 * PHASES
AFTER        = 3 * PHASES
RUN_ON       = 10 * PHASES


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
class CutRun(RestartRun, FailoverRun):
    """Senders on the timer from reset, and a first BCR that cuts one crossing.

    Two commits carry the same settings, so the crossing after the cut
    differs from the cut one in its epoch as well as its BX ID. Both are
    degraded, the cut one because the timer is not synchronized yet and the
    next one because the BCR moves the timeline.
    """


def cut_plan(seed: int, mode: int, release_phase: int):
    changes = {}
    if mode == Mode.SELECTOR:
        changes = dict(source_kind=0x0F0F, sel_slots=list(SELECTOR_SLOTS))
    plan = failover_plan(seed, mode=mode, failover_en=0, **changes)
    if mode == Mode.HCAL:
        plan.route, plan.hcal_lut = sparse_tables(np.random.default_rng(seed))

    # delays found at release phase 0 hold at every later one
    delay = delays_for(plan.latencies, plan.remap, 0, slack=1)
    plan.delay = Delay(delay.h_left, delay.h_down, delay.align, release_phase)
    return plan


async def cut_once(run: CutRun, gap: int) -> int:
    """Configure, commit twice and cut. Returns the cycle in which the restart acts."""
    env, plan = run.env, run.plan

    # the timer from reset is the first segment of the bench timeline
    origin = run.last_reset() + 1 + RESET_SYNC
    env.timeline.segments = [(0, origin, 0)]
    now, _ = env.timeline.locate(env.cycle)
    env.serializer.start(now + 2)
    await run.arm(now + COMMIT_LEAD)

    # same settings into the other bank
    await shadow_free(run)
    await run.write_bank(run.bank(), previous=BankConfig())

    # The main read of schedule crossing ``cut`` is cut. The second commit
    # fires where the crossing read after the cut passes the left point.
    now, _ = env.timeline.locate(env.cycle)
    delay = plan.delay
    cut = now + delay.align - delay.h_left + CUT_LEAD
    await run.arm((cut + 1 - delay.align) % plan.orbit)
    assert env.cycle + 2 < env.timeline.start(cut - delay.align + 1 + delay.h_left), \
        "second commit armed too late"

    # restart ``gap`` cycles after the cut crossing's main check
    effect = env.timeline.start(cut) + gap
    await at_cycle(env, effect - 20 - BCR_EFFECT)
    await run.set_offset_for(effect)
    await run.restart_at(effect)
    await env.until(effect + RUN_ON)
    run.run_model()
    return effect


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
@dataclass
class Tally:
    exact: int = 0
    flagged: int = 0
    own: int = 0
    moved: int = 0
    left_out: int = 0
    cut: int = 0
    errors: List[str] = field(default_factory=list)
    notes: List[str] = field(default_factory=list)


@dataclass
class Sent:
    """Words that one lane sent from a cycle where a header was due."""

    cycle: int
    words: List[int]
    header: bool


def header_text(word: int) -> str:
    header = Header.unpack(word)
    return (f"BX {header.bx} epoch {header.epoch} degraded {header.degraded} "
            f"type {header.ftype} lane ID {header.lane_id}")


def lane_word(run: CutRun, lane: int, cycle: int) -> Tuple[int, int]:
    pins = run.pins[run.env_cycle(cycle)]
    return (pins[4] >> (32 * lane)) & WORD_MASK, (pins[5] >> lane) & 1


def split_lane(run: CutRun, lane: int, first: int, last: int) -> List[Sent]:
    """Frames of one lane whose headers leave from ``first`` to ``last``.

    A frame whose CRC word fails ends at the first marker inside it, which
    is where the next header cut it short. A word without a marker where a
    header is due stands alone.
    """
    sent, cycle = [], first
    while cycle <= last:
        word, _ = lane_word(run, lane, cycle)
        if not is_marker(word):
            sent.append(Sent(cycle, [word], header=False))
            cycle += 1
            continue

        words = [lane_word(run, lane, cycle + index)[0] for index in range(FRAME_WORDS)]
        length = FRAME_WORDS
        if words[-1] != crc16_words(words[:-1]):
            length = next((index for index in range(1, FRAME_WORDS) if is_marker(words[index])),
                          FRAME_WORDS)
        sent.append(Sent(cycle, words[:length], header=True))
        cycle += length
    return sent


def scenario(run: CutRun, gap: int, effect: int):
    """Main releases on either side of the cut, as the model has them."""
    result = run.result
    restart = run.model_cycle(effect)
    mains = result.releases["main"]
    before = max((rel for rel in mains if rel.check_cycle < restart), key=lambda r: r.check_cycle)
    after = min((rel for rel in mains if rel.check_cycle >= restart), key=lambda r: r.check_cycle)

    # the stimulus must make the BX ID and epoch tell the two crossings apart, and the
    # moving first BCR flags the crossing after the cut as well (section 5.1)
    mode = run.plan.mode
    assert after.check_cycle - before.check_cycle == gap, \
        f"the crossing after the BCR starts {after.check_cycle - before.check_cycle} cycles in"
    assert before.degraded and after.degraded, (before.degraded, after.degraded)
    assert all(after.passed[lane] for lane in consumed_lanes("main", mode)), \
        "the crossing after the cut does not pass every lane in the model"
    assert before.epoch != after.epoch and before.bx != after.bx, \
        (before.epoch, after.epoch, before.bx, after.bx)
    return before, after


def window_of(lane: int, pulse: int) -> range:
    last = RESTART_HALO_LAST if lane in (OUT_HALO_DOWN, OUT_HALO_LEFT) else RESTART_MAIN_LAST
    return range(pulse + RESTART_FIRST, pulse + last + 1)


def check_lane(run: CutRun, lane: int, label: str, pulse: int, first: int, last: int,
               after_header: int) -> Tally:
    """One output lane from ``first`` to ``last`` against the rules of a restart window.

    Outside the window every model frame is sent whole and exact, except one
    still being sent when the window opens, which may be cut short. Inside
    it every header is flagged and names its lane and type, and a maxima or
    candidate header carries the BX ID and epoch of its own crossing where
    the model's frame is due, or else those of a crossing in flight.
    """
    tally = Tally()
    mode = run.plan.mode
    name = LANE_NAMES[lane]
    window = window_of(lane, pulse)
    in_flight = range(pulse - FRAME_WORDS + 1, window.start)
    lane_id = run.bank().out_lane_id[lane]
    lane_type = output_type(mode, lane)
    frames = [frame for frame in run.result.frames[lane] if first <= frame.header_cycle <= last]
    due = {frame.header_cycle: frame for frame in frames}
    outside = [frame for frame in frames if frame.header_cycle not in window]
    assert outside and outside[0].header_cycle < window.start, f"{name}: no frame before the window"
    start = outside[0].header_cycle
    sent = split_lane(run, lane, start, last)
    headers = {item.cycle: item for item in sent if item.header}

    # the frame of a cut crossing may leave zero words in its place
    zero_allowed = set(range(window.start, window.stop + FRAME_WORDS - 1))
    for frame in outside:
        if frame.header_cycle in in_flight:
            zero_allowed.update(range(frame.header_cycle, frame.header_cycle + FRAME_WORDS))

    # model frames outside the window
    for frame in outside:
        header = frame.header_cycle
        where = f"{label}, {name} lane, model BX {frame.bx} at BCR + {header - pulse}"
        item = headers.get(header)
        if item is None:
            word, _ = lane_word(run, lane, header)
            tally.errors.append(f"{where}: frame left out unflagged, word {word:#010x} "
                                "where its header is due")
            continue
        if header in in_flight:
            differ = next((index for index, word in enumerate(item.words)
                           if word != frame.words[index]), len(item.words))
            if any(item.words[differ:]):
                tally.errors.append(f"{where}: frame in flight differs from word {differ} on, "
                                    f"{[hex(word) for word in item.words]}")
            else:
                tally.exact += differ == FRAME_WORDS
            continue
        if len(item.words) < FRAME_WORDS:
            word, _ = lane_word(run, lane, header + len(item.words))
            tally.errors.append(f"{where}: cut short after {len(item.words)} words by a header "
                                f"{header_text(word)} at BCR + {header + len(item.words) - pulse}")
        elif item.words != frame.words:
            tally.errors.append(f"{where}: words {[hex(word) for word in item.words]}, "
                                f"expected {[hex(word) for word in frame.words]}")
        else:
            tally.exact += 1

    # crossings in flight at the restart, the next one included
    in_window = {(frame.bx, frame.epoch) for frame in frames
                 if window.start - FRAME_WORDS <= frame.header_cycle <= after_header}

    # what the lane sent
    for item in sent:
        cycle = item.cycle
        where = f"{label}, {name} lane, BCR + {cycle - pulse}"
        if not item.header:
            if item.words[0] or cycle not in zero_allowed:
                tally.errors.append(f"{where}: word {item.words[0]:#010x} where a header is due")
            elif cycle in due:
                tally.left_out += 1
                tally.notes.append(f"{where}: frame of BX {due[cycle].bx} left out")
            continue
        if cycle not in window:
            if cycle not in due:
                tally.errors.append(f"{where}: header {header_text(item.words[0])} outside the "
                                    "window where no frame is due")
            continue

        header = Header.unpack(item.words[0])
        problems = []
        if header.lane_id != lane_id or header.ftype != lane_type:
            problems.append(f"lane ID and type not {lane_id} and {int(lane_type)}")
        if header.degraded != int(lane_type != FrameType.IDLE):
            problems.append("degraded bit wrong")
        own = due.get(cycle)
        if lane in (OUT_MAXIMA, OUT_CAND) and lane_type != FrameType.IDLE:
            if own is not None and (header.bx, header.epoch) != (own.bx, own.epoch):
                problems.append(f"not the BX ID {own.bx} and epoch {own.epoch} of the "
                                "crossing due there")
            elif own is None and (header.bx, header.epoch) not in in_window:
                problems.append(f"BX ID and epoch of no crossing in flight "
                                f"{sorted(in_window)}")
            elif own is not None:
                tally.own += 1
            else:
                tally.moved += 1
        if problems:
            tally.errors.append(f"{where}: header {header_text(item.words[0])}, "
                                + ", ".join(problems))
            continue
        tally.flagged += 1
        if own is None or (header.bx, header.epoch) != (own.bx, own.epoch):
            model = "none" if own is None else f"BX {own.bx} epoch {own.epoch}"
            tally.notes.append(f"{where}: header {header_text(item.words[0])}, model frame "
                               f"due there {model}")

    # out_valid high throughout
    low = [cycle - pulse for cycle in range(start, last + FRAME_WORDS)
           if not lane_word(run, lane, cycle)[1]]
    if low:
        tally.errors.append(f"{label}, {name} lane: out_valid low at BCR + {low[:8]}")
    return tally


async def cut_crossings(dut, mode: int, gap: int):
    """Restarts that start the next crossing ``gap`` cycles after the cut one, at release
    phases 0 to gap - 1, each behind a reset of its own."""
    seed = seed_of(MODULE, "cut_crossings") + 100 * mode + 10 * gap
    errors, previous, totals = [], None, Tally()
    for release_phase in range(gap):
        plan = cut_plan(seed + release_phase, mode, release_phase)
        if previous is None:
            run = CutRun(dut, plan)
            await run.start()
        else:
            run = CutRun(dut, plan, previous.env)
            await run.follow(previous)
        previous = run

        effect = await cut_once(run, gap)
        before, after = scenario(run, gap, effect)
        label = (f"{MODE_NAMES[mode]} gap {gap} RELEASE_PHASE {release_phase}, restart "
                 f"{gap - release_phase} cycles after the main check of BX {before.bx}")
        first = run.model_cycle(effect) - BEFORE
        after_header = after.check_cycle + MAIN_TO_HEADER
        last = after_header + AFTER
        pulse = run.model_cycle(run.bcr_cycles[0])
        assert run.result.timeline.jumps == [pulse], run.result.timeline.jumps

        # the cut crossing's frames lie in the window, the next crossing's just after it
        for lane in (OUT_MAXIMA, OUT_CAND):
            cut = run.result.frame_at(lane, before.check_cycle + MAIN_TO_HEADER)
            following = run.result.frame_at(lane, after_header)
            assert cut is not None and following is not None, f"{LANE_NAMES[lane]}: no model frame"
            assert cut.header_cycle in window_of(lane, pulse), cut.header_cycle - pulse
            assert following.header_cycle not in window_of(lane, pulse)
            totals.cut += 1

        tally = Tally()
        for lane in range(len(run.result.frames)):
            lane_tally = check_lane(run, lane, label, pulse, first, last, after_header)
            for name in ("exact", "flagged", "own", "moved", "left_out"):
                setattr(tally, name, getattr(tally, name) + getattr(lane_tally, name))
            tally.errors += lane_tally.errors
            tally.notes += lane_tally.notes
        dut._log.info(f"{label}: {tally.exact} frames equal to the model, {tally.flagged} "
                      f"headers flagged in the windows ({tally.own} at their own crossing's "
                      f"cycle, {tally.moved} elsewhere), {tally.left_out} frames left out, "
                      f"{len(tally.errors)} problems")
        for note in tally.notes:
            dut._log.info(f"allowed in the window: {note}")
        for error in tally.errors:
            dut._log.info(f"problem: {error}")
        errors += tally.errors
        totals.exact += tally.exact
        totals.flagged += tally.flagged
        totals.own += tally.own

    assert not errors, f"{len(errors)} problems:\n" + "\n".join(errors[:16])
    assert totals.cut >= 2 * gap, f"only {totals.cut} cut crossings in the model"
    assert totals.own >= gap, f"only {totals.own} headers at their own crossing's cycle"
    assert totals.flagged >= 2 * gap and totals.exact >= 20 * gap, \
        f"{totals.flagged} flagged headers and {totals.exact} exact frames checked"


# ----------------------------------------------------------------------------
# Cases, one cocotb test per chip mode and gap
# ----------------------------------------------------------------------------
def case_name(mode: int, gap: int) -> str:
    return f"{MODE_NAMES[mode]}_gap{gap}"


def _case(mode: int, gap: int):
    async def case(dut):
        await cut_crossings(dut, mode, gap)

    case.__name__ = case.__qualname__ = case_name(mode, gap)
    case.__doc__ = f"{MODE_NAMES[mode].upper()} mode, next crossing {gap} cycles after the cut one."
    return cocotb.test()(case)


for _mode in MODE_NAMES:
    for _gap in GAPS:
        globals()[case_name(_mode, _gap)] = _case(_mode, _gap)


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [case_name(mode, gap) for mode in MODE_NAMES for gap in GAPS]


@pytest.mark.parametrize("testcase", TESTS)
def test_cut_crossing_header(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

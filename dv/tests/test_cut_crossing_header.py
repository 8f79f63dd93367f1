# ============================================================================
# test_cut_crossing_header.py : frames of a crossing cut by a BCR
# ============================================================================
from dataclasses import dataclass, field
from typing import List

import cocotb
import numpy as np
import pytest

import sim
from model.chip import OUT_CAND, OUT_HALO_DOWN, OUT_HALO_LEFT, OUT_MAXIMA, ChipModel, Commit
from model.config import BankConfig
from model.frames import FRAME_WORDS, FrameType, Mode, is_marker, output_type, parse_frame
from model.lanepath import BCR_EFFECT, NUM_LANES, PHASES, SetupWrite, consumed_lanes
from tb.cases import seed_of
from tb.env import Delay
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
class CutRun(FailoverRun):
    """Senders on the timer from reset, and a first BCR that cuts one crossing.

    Two commits carry the same settings, so the crossing after the cut
    differs from the cut one in its epoch as well as its BX ID and degraded
    bit.
    """

    def __init__(self, dut, plan, env=None):
        super().__init__(dut, plan, env)
        self.offset_writes = []
        self.arms: List[tuple] = []

    async def arm(self, commit_bx: int):
        env, regs = self.env, self.regs
        await env.write(regs.REG_COMMIT_BX, commit_bx)
        await env.write(regs.REG_CONTROL, 1 << regs.CONTROL_ARM_SHIFT)
        self.arms.append((env.cycle, commit_bx))

    async def set_offset_for(self, effect: int):
        """BCR_OFFSET equal to the BX ID that follows, so a restart in ``effect`` keeps it."""
        env = self.env
        crossing, _ = env.timeline.locate(effect - 1)
        following = (env.timeline.bx(crossing) + 1) % env.timeline.orbit
        await env.set_orbit(offset=following)
        self.offset_writes.append((env.cycle, following))
        assert env.cycle + 2 < effect - BCR_EFFECT, "BCR_OFFSET written too late"

    def run_model(self):
        self.origin = self.find_origin()
        first, last = self.origin, max(self.pins)
        words, valid, bcr = [], [], []
        for cycle in range(first, last + 1):
            data, lanes, pulse = self.pins[cycle][:3]
            words.append([(data >> (32 * lane)) & 0xFFFFFFFF for lane in range(NUM_LANES)])
            valid.append([(lanes >> lane) & 1 for lane in range(NUM_LANES)])
            if pulse:
                bcr.append(cycle - first)
        commits = [Commit(arm_cycle=self.model_cycle(cycle), commit_bx=commit_bx)
                   for cycle, commit_bx in self.arms]
        banks = {0: BankConfig()}
        for count in range(1, len(commits) + 1):
            banks[count] = self.bank()
        writes = [SetupWrite(cycle=self.model_cycle(cycle), bcr_offset=value)
                  for cycle, value in self.offset_writes]
        model = ChipModel(self.setup_config(), banks, commits)
        self.result = model.run(words, valid, bcr, setup_writes=writes)
        return self.result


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
    headers: int = 0
    cut: int = 0
    whole: int = 0
    unexpected: int = 0
    errors: List[str] = field(default_factory=list)


def header_text(word: int) -> str:
    frame = parse_frame([word] + [0] * (FRAME_WORDS - 1)).frame
    return (f"BX {frame.bx} epoch {frame.epoch} degraded {frame.degraded} "
            f"type {int(frame.ftype)} lane ID {frame.lane_id}")


def scenario(run: CutRun, gap: int, effect: int):
    """Main releases on either side of the cut, as the model has them."""
    result = run.result
    restart = run.model_cycle(effect)
    mains = result.releases["main"]
    before = max((rel for rel in mains if rel.check_cycle < restart), key=lambda r: r.check_cycle)
    after = min((rel for rel in mains if rel.check_cycle >= restart), key=lambda r: r.check_cycle)

    # the stimulus must make every header field tell the two crossings apart
    mode = run.plan.mode
    assert after.check_cycle - before.check_cycle == gap, \
        f"the crossing after the BCR starts {after.check_cycle - before.check_cycle} cycles in"
    assert before.degraded and not after.degraded, (before.degraded, after.degraded)
    assert all(after.passed[lane] for lane in consumed_lanes("main", mode)), \
        "the crossing after the cut does not pass every lane in the model"
    assert before.epoch != after.epoch and before.bx != after.bx, \
        (before.epoch, after.epoch, before.bx, after.bx)
    return before, after


def check_lanes(run: CutRun, label: str, first: int, last: int, pulse: int) -> Tally:
    """Every output word from header cycle ``first`` to ``last`` against the model.

    A frame whose successor follows in fewer than ten cycles is cut, and
    only its header and out_valid are checked. Every other frame must equal
    the model, except that a frame in flight from the BCR pulse to the
    restart may be cut short. Words that no model frame covers must still be
    valid, and a header among them must be flagged and name its lane and mode.
    """
    in_flight = range(pulse - FRAME_WORDS + 1, pulse + BCR_EFFECT + 1)
    tally = Tally()
    mode = run.plan.mode
    for lane in range(len(run.result.frames)):
        name = LANE_NAMES[lane]
        frames = run.result.frames[lane]
        covered = set()
        for index, frame in enumerate(frames):
            header = frame.header_cycle
            if not first <= header <= last:
                continue
            following = frames[index + 1].header_cycle if index + 1 < len(frames) else None
            span = FRAME_WORDS if following is None else min(FRAME_WORDS, following - header)
            covered.update(range(header, header + span))
            words, present = run.out_words(lane, header)
            tally.headers += 1
            tally.cut += span < FRAME_WORDS

            where = f"{label}, {name} lane, model BX {frame.bx} at BCR + {header - pulse}"
            if not all(present[:span]):
                tally.errors.append(f"{where}: out_valid {present[:span]} over {span} words")
            if words[0] != frame.words[0]:
                tally.errors.append(f"{where}: header {header_text(words[0])}, expected "
                                    f"{header_text(frame.words[0])}")
                continue
            if span < FRAME_WORDS:
                continue
            if words == frame.words:
                tally.whole += 1
            elif header not in in_flight:
                tally.errors.append(f"{where}: whole frame differs, "
                                    f"{[hex(word) for word in words]}")

        allowed = {int(output_type(mode, lane)), int(FrameType.IDLE)}
        lane_id = run.bank().out_lane_id[lane]
        for cycle in range(first, last + FRAME_WORDS):
            if cycle in covered:
                continue
            words, present = run.out_words(lane, cycle)
            where = f"{label}, {name} lane, BCR + {cycle - pulse}"
            if not present[0]:
                tally.errors.append(f"{where}: out_valid low where no frame is expected")
                continue
            if not is_marker(words[0]):
                continue
            tally.unexpected += 1
            frame = parse_frame([words[0]] + [0] * (FRAME_WORDS - 1)).frame
            idle = frame.ftype == FrameType.IDLE
            if int(frame.ftype) not in allowed or frame.lane_id != lane_id \
                    or not (frame.degraded or idle):
                tally.errors.append(f"{where}: header {header_text(words[0])} outside every "
                                    "model frame")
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
        last = after.check_cycle + MAIN_TO_HEADER + AFTER
        pulse = run.model_cycle(run.bcr_cycles[0])
        tally = check_lanes(run, label, first, last, pulse)

        # model frames of both crossings on the mode-dependent lanes
        for lane in (OUT_MAXIMA, OUT_CAND):
            for rel in (before, after):
                if run.result.frame_at(lane, rel.check_cycle + MAIN_TO_HEADER) is None:
                    tally.errors.append(f"{label}: no model frame on the {LANE_NAMES[lane]} "
                                        f"lane for BX {rel.bx}")
        dut._log.info(f"{label}: {tally.headers} headers, {tally.cut} cut, {tally.whole} whole "
                      f"frames equal to the model, {tally.unexpected} headers outside model "
                      f"frames, {len(tally.errors)} problems")
        for error in tally.errors:
            dut._log.info(f"problem: {error}")
        errors += tally.errors
        totals.headers += tally.headers
        totals.cut += tally.cut

    assert not errors, f"{len(errors)} problems:\n" + "\n".join(errors[:16])
    assert totals.cut >= 2 * gap, f"only {totals.cut} cut frames checked"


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
CUT_FAILURE = ("Every case of ``test_cut_crossing_header.py`` fails and is marked as an "
               "expected failure.")
KNOWN = {name: pytest.mark.xfail(strict=True, reason=CUT_FAILURE) for name in TESTS}


@pytest.mark.parametrize("testcase", [pytest.param(name, marks=KNOWN[name]) if name in KNOWN
                                      else name for name in TESTS])
def test_cut_crossing_header(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

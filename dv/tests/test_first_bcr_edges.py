# ============================================================================
# test_first_bcr_edges.py : first BCR window at its edges
# ============================================================================
from dataclasses import dataclass
from typing import List, Optional, Tuple

import cocotb
import pytest

import sim
from model.frames import Mode
from model.lanepath import BCR_DISTURB, BCR_EFFECT, CHECK_OFFSET, PHASES, SetupWrite
from tb.cases import seed_of
from tb.env import MAIN_TO_HEADER, Delay
from tb.pin_apb import PinTransfer
from tb.serializer import Fault
from test_first_bcr_window import (BCR_LEAD, CLEAN_AFTER, FIRST_BX, FirstBcrRun, case_plan,
                                   clean_after, old_timeline_reads, rule_errors)
from test_hcal_lut_bcr import shadow_free
from test_lane_path import at_cycle, restart_skip, schedule_starts

MODULE        = "test_first_bcr_edges"
LAST_INDEX    = BCR_DISTURB - 1
SHORT_ORBIT   = 64
SHORT_OFFSET  = 10
NATURAL_AFTER = 9
RESET_AFTER   = 12
WRITE_AFTER   = 10


@dataclass
class Edge:
    """A first BCR in ``phase`` of BX ID B that loads BCR_OFFSET B + ``move``.

    ``bx`` picks B on the timer from reset, the first such crossing from
    FIRST_BX on, and ``read_at`` is the schedule crossing of the window, counted
    from 0, in which the main point reads the last frame sent before the BCR.
    With ``silence`` the senders leave out the crossing of the new timeline that
    carries the BX ID of that frame, which would otherwise overwrite its slot.
    """

    phase: int
    move: int
    release_phase: int = 0
    crossings: int = 1
    orbit: Optional[int] = None
    bx: Optional[int] = None
    read_at: Optional[int] = None
    natural_after: Optional[int] = None
    silence: bool = False
    second_gap: Optional[int] = None

    @property
    def latency(self) -> int:
        return PHASES * self.crossings + (self.phase + 2) % PHASES

    def __str__(self) -> str:
        orbit = f", ORBIT_LEN {self.orbit}" if self.orbit else ""
        extra = (f", natural BCR {self.natural_after} crossings on"
                 if self.natural_after is not None else "")
        if self.second_gap is not None:
            extra += f", second pulse {self.second_gap} cycles on"
        return (f"BCR in phase {self.phase}, BCR_OFFSET B{self.move:+d}, "
                f"RELEASE_PHASE {self.release_phase}{orbit}{extra}")


def edge_plan(seed: int, mode: int, edge: Edge):
    plan = case_plan(seed, mode, edge)
    if edge.orbit is not None:
        plan.orbit = edge.orbit
        plan.bcr_offset = SHORT_OFFSET
    return plan


class SetupRun(FirstBcrRun):
    """A first BCR run with DELAY writes under traffic, given to the model as made."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.delay_writes: List[Tuple[int, Delay]] = []

    def sync_setup_writes(self) -> List[SetupWrite]:
        writes = super().sync_setup_writes()
        for cycle, delay in self.delay_writes:
            fields = (delay.h_left, delay.h_down, delay.align, delay.phase)
            writes.append(SetupWrite(cycle=self.model_cycle(cycle), delay=fields))
        return writes

    async def write_delay(self, delay: Delay) -> int:
        """DELAY write, which must be accepted. Returns the cycle it completed in."""
        transfer = PinTransfer(self.env, self.regs.REG_DELAY, delay.pack())
        await self.env.set_delay(delay)
        cycle = transfer.completions[0][0]
        self.delay_writes.append((cycle, delay))
        return cycle


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
async def first_bcr(run: FirstBcrRun, now: int, edge: Edge) -> int:
    """BCR_OFFSET and the pulse of the first BCR. Returns the cycle of the pulse."""
    env = run.env
    timeline = env.timeline
    crossing = now + FIRST_BX
    while edge.bx is not None and timeline.bx(crossing) != edge.bx:
        crossing += 1
    pulse = timeline.start(crossing) + edge.phase
    offset = (timeline.bx(crossing) + edge.move) % timeline.orbit
    if edge.silence:
        # the new timeline numbers its first crossing after the one the pulse cuts
        old_bx = timeline.bx(crossing - edge.crossings)
        repeat = crossing + 1 + (old_bx - offset) % timeline.orbit
        for lane, setup in enumerate(env.serializer.lanes):
            if setup.active:
                env.serializer.inject(lane, repeat, Fault.silence())
    await at_cycle(env, pulse - BCR_LEAD)
    await env.set_orbit(offset=offset)
    run.offset_writes.append((env.cycle, offset))
    return await run.bcr(pulse)


async def natural_bcr(run: FirstBcrRun, pulse: int, crossings: int) -> int:
    """A BCR that changes nothing, acting ``crossings`` crossings after the first restart."""
    env = run.env
    crossing, _ = env.timeline.locate(pulse + BCR_EFFECT)
    effect = env.timeline.start(crossing + crossings)
    await at_cycle(env, effect - BCR_EFFECT - BCR_LEAD)
    await run.set_offset_for(effect)
    second = await run.restart_at(effect)
    assert env.moves[-1] == pulse, f"the BCR in cycle {second} moved the timeline"
    return second


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
def old_read_indices(run: FirstBcrRun, effect: int, starts: List[int],
                     window_end: int) -> List[int]:
    """Schedule crossings from the restart whose main read takes frames sent before the BCR."""
    found = old_timeline_reads(run, effect, window_end)
    indices = []
    for rel in run.result.releases["main"]:
        if effect <= rel.check_cycle < window_end and rel.bx in found:
            indices.append(starts.index(rel.check_cycle - CHECK_OFFSET["main"]))
    return sorted(indices)


def window_errors(run: FirstBcrRun, pulses: List[int], sent: int, edge: Edge,
                  opened: Optional[int] = None) -> List[str]:
    """Flags up to the window end of the last pulse, the read of old frames, and the frames
    around them. Every pulse moves the timeline and each after the first is a BCR error.
    A window that a setup write in cycle ``opened`` starts later replaces the pulse's."""
    result = run.result
    timeline = result.timeline
    moved = [run.model_cycle(pulse) for pulse in pulses]
    errors = []
    if timeline.jumps != moved or timeline.bcr_errors != moved[1:]:
        errors.append(f"model moves {timeline.jumps} and BCR errors {timeline.bcr_errors}, "
                      f"pulses in model cycles {moved}")
        return errors
    starts = schedule_starts(timeline, moved[-1])
    window = starts
    if opened is not None:
        window = [cycle for cycle in starts if cycle > run.model_cycle(opened)]
    window_end = window[BCR_DISTURB]

    # every frame read up to the window end carries the flag (section 5.1)
    first = run.model_cycle(sent)
    seen, problems = rule_errors(run, first, window_end)
    errors += problems[:10]
    if not seen:
        errors.append("no whole frame before the end of the window")

    # the stimulus must reach the schedule crossing it was made for
    indices = old_read_indices(run, moved[0] + BCR_EFFECT, starts, window_end)
    if edge.read_at is not None and (not indices or indices[-1] != edge.read_at):
        errors.append(f"frames sent before the BCR read in window crossings {indices}, "
                      f"expected the last in {edge.read_at}")
    errors += clean_after(run, window_end)

    for pulse in moved:
        run.skip_windows.append(restart_skip(timeline, pulse))
    errors += run.compare(since=first) + run.check_counters()
    run.dut._log.info(f"{edge}: {seen} frames flagged up to the window end, old frames read "
                      f"in window crossings {indices}, compared {run.compared}")
    return errors


# ----------------------------------------------------------------------------
# One case
# ----------------------------------------------------------------------------
async def run_edge(dut, seed: int, mode: int, edge: Edge,
                   previous: Optional[FirstBcrRun]) -> Tuple[FirstBcrRun, List[str]]:
    plan = edge_plan(seed, mode, edge)
    run = FirstBcrRun(dut, plan, previous.env if previous else None)
    _, now = await run.begin(previous)
    env = run.env
    sent = env.timeline.start(now + 2)

    pulse = await first_bcr(run, now, edge)
    pulses = [pulse]
    if edge.natural_after is not None:
        await natural_bcr(run, pulse, edge.natural_after)
    if edge.second_gap is not None:
        second = await run.bcr(None if edge.second_gap == 1 else pulse + edge.second_gap)
        assert env.moves[-2:] == [pulse, second], f"BCRs {env.moves[-2:]} did not both move"
        pulses.append(second)

    effect = pulses[-1] + BCR_EFFECT
    end = effect + edge.release_phase + PHASES * (BCR_DISTURB + plan.delay.align + CLEAN_AFTER + 2)
    await env.until(end + MAIN_TO_HEADER)
    await run.finish()
    run.run_model()
    label = f"{Mode(mode).name}, {edge}"
    return run, [f"{label}: {text}" for text in window_errors(run, pulses, sent, edge)]


async def run_edges(dut, cases: List[Tuple[int, Edge]], name: str):
    seed = seed_of(MODULE, name)
    previous, errors = None, []
    for index, (mode, edge) in enumerate(cases):
        previous, found = await run_edge(dut, seed + index, mode, edge, previous)
        errors += found
    assert not errors, "\n".join(errors[:30])


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def last_window_crossing(dut):
    """ECAL: a BCR 25 crossings back stores the frame of B - 1 at window distance 31, so the
    main point reads it in the last schedule crossing of the window, at RELEASE_PHASE 0 and 1."""
    cases = [(Mode.ECAL, Edge(5, -25, read_at=LAST_INDEX, silence=True)),
             (Mode.ECAL, Edge(5, -25, 1, read_at=LAST_INDEX, silence=True))]
    await run_edges(dut, cases, "last_window_crossing")


@cocotb.test()
async def orbit_wrap(dut):
    """On a 64-crossing orbit. Selector: the BCR comes in BX ID 3, just after the wrap, and
    moves back across it, with the old frame read in the last window crossing. HCAL: the BCR
    comes in BX ID 62 and moves forward across the wrap to BX ID 0."""
    cases = [(Mode.SELECTOR, Edge(5, -25, orbit=SHORT_ORBIT, bx=3, read_at=LAST_INDEX,
                                    silence=True)),
             (Mode.HCAL, Edge(5, 2, orbit=SHORT_ORBIT, bx=SHORT_ORBIT - 2, read_at=4))]
    await run_edges(dut, cases, "orbit_wrap")


@cocotb.test()
async def natural_bcr_in_window(dut):
    """ECAL: a BCR that changes nothing, nine crossings into the first BCR's window, neither
    restarts nor ends it, and counts no error."""
    cases = [(Mode.ECAL, Edge(5, -25, read_at=LAST_INDEX, natural_after=NATURAL_AFTER,
                                silence=True)),
             (Mode.ECAL, Edge(0, 4, 1, natural_after=NATURAL_AFTER))]
    await run_edges(dut, cases, "natural_bcr_in_window")


@cocotb.test()
async def reset_in_window(dut):
    """ECAL: a reset inside the first BCR's window, then a natural first BCR, which must start
    no window of its own and count no error."""
    seed = seed_of(MODULE, "reset_in_window")
    edge = Edge(5, 3)
    plan = edge_plan(seed, Mode.ECAL, edge)
    cut = FirstBcrRun(dut, plan)
    _, now = await cut.begin(None)
    pulse = await first_bcr(cut, now, edge)
    await cut.env.until(pulse + BCR_EFFECT + PHASES * RESET_AFTER)
    regs = cut.regs
    status = await cut.env.read(regs.REG_STATUS)
    assert status >> regs.STATUS_BX_SYNCED_SHIFT & 1, f"STATUS 0x{status:08x} before the reset"

    # the next run stops the senders and resets about 20 crossings into the window
    natural = Edge(PHASES - BCR_EFFECT, 1)
    plan = edge_plan(seed + 1, Mode.ECAL, natural)
    run = FirstBcrRun(dut, plan, cut.env)
    _, now = await run.begin(cut)
    assert run.last_reset() < pulse + BCR_EFFECT + PHASES * BCR_DISTURB, "reset after the window"
    env = run.env
    sent = env.timeline.start(now + 2)
    pulse = await first_bcr(run, now, natural)
    effect = pulse + BCR_EFFECT
    await env.until(effect + PHASES * (plan.delay.align + CLEAN_AFTER + 2) + MAIN_TO_HEADER)
    await run.finish()
    run.run_model()

    timeline = run.result.timeline
    errors = []
    if timeline.jumps or timeline.bcr_errors or timeline.synced_at != run.model_cycle(pulse):
        errors.append(f"model moves {timeline.jumps}, BCR errors {timeline.bcr_errors}, "
                      f"synced at {timeline.synced_at}")
    errors += clean_after(run, run.model_cycle(effect))
    errors += run.compare(since=run.model_cycle(sent)) + run.check_counters()
    dut._log.info(f"natural first BCR after a reset in the window, compared {run.compared}")
    assert not errors, "\n".join(errors[:30])


@cocotb.test()
async def first_bcr_pair(dut):
    """A second pulse one cycle after the first BCR in ECAL, two in HCAL and three in selector
    mode. The second restart acts while BX_SYNCED is set, so it is a BCR error, and the window
    runs from it."""
    cases = [(Mode.ECAL, Edge(5, 3, second_gap=1)), (Mode.HCAL, Edge(5, -2, second_gap=2)),
             (Mode.SELECTOR, Edge(2, 4, second_gap=3))]
    await run_edges(dut, cases, "first_bcr_pair")


async def setup_case(dut, seed: int, edge: Edge, previous: Optional[SetupRun],
                     in_window: bool) -> Tuple[SetupRun, List[str]]:
    """A DELAY write under ECAL traffic, inside the first BCR's window (ALIGN 7 to 8) or before
    the first BCR (RELEASE_PHASE 0 to 6), whose restart then falls in the release-phase wait."""
    plan = edge_plan(seed, Mode.ECAL, edge)
    run = SetupRun(dut, plan, previous.env if previous else None)
    _, now = await run.begin(previous)
    env = run.env
    timeline = env.timeline
    sent = timeline.start(now + 2)
    opened = None
    if in_window:
        pulse = await first_bcr(run, now, edge)
        await at_cycle(env, pulse + BCR_EFFECT + PHASES * WRITE_AFTER)
        opened = await run.write_delay(Delay(plan.delay.h_left, plan.delay.h_down,
                                             plan.delay.align + 1, plan.delay.phase))
    else:
        # DELAY is refused until the commit from reset has freed the shadow bank
        await shadow_free(run)

        # BCR_OFFSET, the write, then a pulse whose restart acts in the last cycle of the wait
        crossing = timeline.locate(env.cycle)[0] + 3
        offset = (timeline.bx(crossing + 1) + edge.move) % timeline.orbit
        await env.set_orbit(offset=offset)
        run.offset_writes.append((env.cycle, offset))
        await at_cycle(env, timeline.start(crossing) + 1)
        phase = PHASES - 4
        write = await run.write_delay(Delay(plan.delay.h_left, plan.delay.h_down,
                                            plan.delay.align, phase))
        assert timeline.locate(write)[1] < PHASES - 2, "write completed at offset 8 or 9"
        pulse = await run.bcr(timeline.start(crossing + 1) + phase - 1 - BCR_EFFECT)

    effect = pulse + BCR_EFFECT
    end = effect + PHASES * (WRITE_AFTER + BCR_DISTURB + plan.delay.align + CLEAN_AFTER + 3)
    await env.until(end + MAIN_TO_HEADER)
    await run.finish()
    run.run_model()
    label = "DELAY write in the window" if in_window else "BCR in a release-phase wait"
    errors = window_errors(run, [pulse], sent, edge, opened)
    timeline = run.result.timeline
    if in_window and timeline.moves[-1] != run.model_cycle(opened):
        errors.append(f"the model does not move at the write in cycle {opened}")
    restart = run.model_cycle(effect)
    if not in_window and (timeline.offset[restart - 1] is not None
                          or timeline.offset[restart] != PHASES - run.env.delay.phase):
        errors.append(f"the restart is not in the wait, offsets "
                      f"{timeline.offset[restart - 1]} and {timeline.offset[restart]}")
    return run, [f"{label}, {edge}: {text}" for text in errors]


@cocotb.test()
async def setup_write_and_first_bcr(dut):
    """ECAL: a DELAY write ten crossings into the first BCR's window restarts the window from
    the write, and a first BCR whose restart falls in a release-phase wait starts its window
    with the new RELEASE_PHASE (sections 5.1 and 5.4)."""
    seed = seed_of(MODULE, "setup_write_and_first_bcr")
    run, errors = await setup_case(dut, seed, Edge(5, 3), None, True)
    _, found = await setup_case(dut, seed + 1, Edge(0, -2), run, False)
    errors += found
    assert not errors, "\n".join(errors[:30])


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = ["last_window_crossing", "orbit_wrap", "natural_bcr_in_window", "reset_in_window",
         "first_bcr_pair", "setup_write_and_first_bcr"]


@pytest.mark.parametrize("testcase", TESTS)
def test_first_bcr_edges(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

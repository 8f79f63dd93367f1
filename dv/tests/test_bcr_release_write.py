# ============================================================================
# test_bcr_release_write.py : RELEASE_PHASE written just after a moving BCR
# ============================================================================
from dataclasses import dataclass, field
from typing import Dict, List, Optional, Tuple

import cocotb
import pytest

import sim
from model.chip import RESTART_FIRST, RESTART_HALO_LAST, RESTART_MAIN_LAST
from model.frames import FRAME_WORDS, WORD_MASK, FrameType, Mode, OutLane, parse_frame
from model.lanepath import BCR_DISTURB, SetupWrite
from tb.env import BCR_EFFECT, HALO_TO_HEADER, MAIN_TO_HEADER, PHASES, Delay
from test_commit_traffic import TWIN_LANE, TWIN_LOGICAL, TrafficRun
from test_lane_path import delays_for
from test_registers import ARMED, BX_SYNCED, IRQ_BCR_ERROR, NUM_LANES, SHADOW_FREE, started
from test_setup_traffic import write_at
from test_silent_frames import as_sent

ORBIT       = 211
BCR_OFFSET  = 9
OLD_PHASE   = 9
CUT_PHASE   = 5
BCR_LEAD    = 30
SETTLE      = BCR_DISTURB + 8
CLEAN_AFTER = 8
BEFORE      = 6
SEED_STRIDE = 41
ALL_LANES   = 0xF
LATE_OFFSET = PHASES - 2
WAIT_MARGIN = 3

LANE_LAG  = {OutLane.MAXIMA: MAIN_TO_HEADER, OutLane.CANDIDATES: MAIN_TO_HEADER,
             OutLane.HALO_DOWN: HALO_TO_HEADER, OutLane.HALO_LEFT: HALO_TO_HEADER}
LANE_LAST = {OutLane.MAXIMA: RESTART_MAIN_LAST, OutLane.CANDIDATES: RESTART_MAIN_LAST,
             OutLane.HALO_DOWN: RESTART_HALO_LAST, OutLane.HALO_LEFT: RESTART_HALO_LAST}

# Writes of each case, as (cycles after the BCR pulse, new RELEASE_PHASE). A write
# that follows the one before by three cycles goes out back to back on the bus.
CASES = {
    "write_1_after_bcr":      [(1, 4)],
    "write_3_after_bcr":      [(3, 0)],
    "write_6_after_bcr":      [(6, 5)],
    "write_9_after_bcr":      [(9, 8)],
    "two_writes_in_crossing": [(3, 2), (6, 6)],
    "two_writes_into_wait":   [(9, 3), (12, 0)],
}


# ----------------------------------------------------------------------------
# Schedule arithmetic
# ----------------------------------------------------------------------------
def phase_from(restart: int, cycle: int, phase: int) -> int:
    """First cycle from ``cycle`` on whose timer phase is ``phase``, phase 0 in ``restart``."""
    while (cycle - restart) % PHASES != phase:
        cycle += 1
    return cycle


def spec_landing(restart: int, old: int, writes: List[Tuple[int, int]]) -> Optional[int]:
    """First offset 0 after a restart in ``restart``, or None where the rules say nothing.

    ``writes`` are the (completion cycle, value) pairs of RELEASE_PHASE writes.
    A write before the restart meets no rule, because the schedule crossing in
    progress at the write never reaches its end.
    """
    if any(cycle < restart for cycle, _ in writes):
        return None
    entered = (-old) % PHASES
    end = restart + PHASES - 1 - entered
    landing = None
    for cycle, value in writes:
        offset = entered + cycle - restart
        if offset < LATE_OFFSET:
            landing = phase_from(restart, end + 1, value)
        elif landing is not None and end < cycle <= landing - WAIT_MARGIN:
            landing = phase_from(restart, cycle + WAIT_MARGIN, value)
        else:
            raise ValueError(f"a write in cycle {cycle} lies outside the cases of this test")
    return end + 1 if landing is None else landing


# ----------------------------------------------------------------------------
# Output words
# ----------------------------------------------------------------------------
@dataclass
class Verdict:
    landing: Optional[int] = None
    problems: List[str] = field(default_factory=list)
    counts: Dict[str, int] = field(default_factory=dict)

    def add(self, key: str, amount: int = 1):
        self.counts[key] = self.counts.get(key, 0) + amount


class OutputRecord:
    """out_valid and out_data of every cycle."""

    def __init__(self, dut):
        self.dut = dut
        self.cycles: Dict[int, Tuple[int, int]] = {}

    def sample(self, cycle: int):
        dut = self.dut
        self.cycles[cycle] = (dut.out_valid.value.to_unsigned(), dut.out_data.value.to_unsigned())

    def frame(self, lane: int, header: int) -> Tuple[List[int], bool]:
        """Ten words from ``header`` on, and whether out_valid was high on all of them."""
        words, whole = [], True
        for cycle in range(header, header + FRAME_WORDS):
            valid, data = self.cycles.get(cycle, (0, 0))
            whole = whole and bool(valid >> lane & 1)
            words.append(data >> (32 * lane) & WORD_MASK)
        return words, whole

    def good_frame(self, lane: int, header: int):
        """The parsed frame when ten whole words from ``header`` pass marker and CRC."""
        words, whole = self.frame(lane, header)
        parsed = parse_frame(words)
        return parsed.frame if whole and parsed.ok else None

    def first_header(self, lane: int, first: int, last: int) -> Optional[int]:
        for cycle in range(first, last + 1):
            if self.good_frame(lane, cycle) is not None:
                return cycle
        return None


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
class ReleaseRun:
    """ECAL traffic, a BCR error and RELEASE_PHASE writes close behind it."""

    def __init__(self, bench, seed: int):
        self.bench = bench
        self.env = bench.env
        self.run = TrafficRun(bench, Mode.ECAL, seed, ORBIT, BCR_OFFSET, natural_bcr=False)

        # every read point keeps one crossing of slack at release phase 0, the earliest
        need = list(self.run.latencies)
        need[TWIN_LOGICAL] = max(need[TWIN_LOGICAL], need[TWIN_LANE])
        base = delays_for(need, list(range(NUM_LANES)), 0, slack=1)
        self.run.delay = Delay(base.h_left, base.h_down, base.align, OLD_PHASE)
        self.record = OutputRecord(bench.dut)
        self.pulse = None
        self.restart = None
        self.writes: List[Tuple[int, int]] = []
        self.end = None

    def delay_with(self, phase: int) -> Delay:
        delay = self.run.delay
        return Delay(delay.h_left, delay.h_down, delay.align, phase)

    async def start(self):
        bench, env, run = self.bench, self.env, self.run
        env.add_sampler(self.record.sample)
        await run.start()
        await env.until(env.moves[0] + PHASES * (SETTLE + run.delay.align))
        await bench.wait_status(SHADOW_FREE | ARMED, SHADOW_FREE, bench.free_wait(),
                                "first commit fired and the shadow bank free")

    async def write_phase(self, phase: int, completes: int, back_to_back: bool) -> int:
        """DELAY with a new RELEASE_PHASE, completing in ``completes``, recorded for the model."""
        bench, regs, run = self.bench, self.bench.regs, self.run
        delay = self.delay_with(phase)
        write = SetupWrite(0, delay=(delay.h_left, delay.h_down, delay.align, delay.phase))
        if not back_to_back:
            done = await write_at(run, regs.REG_DELAY, delay.pack(), write, completes)
        else:
            # the setup phase takes the cycle right after the last transfer ended
            access = await bench.apb.transfer(True, regs.REG_DELAY, delay.pack(), now=True)
            bench.check(not access.error and access.last == completes,
                        f"DELAY 0x{delay.pack():08x} back to back: PSLVERR {int(access.error)}, "
                        f"completed in cycle {access.last}, due {completes}")
            done = write.cycle = access.last
            run.setup_writes.append(write)
        self.writes.append((done, phase))
        return done

    async def bcr_and_writes(self, writes: List[Tuple[int, int]]):
        bench, env = self.bench, self.env
        pulse = env.cycle + BCR_LEAD
        while env.timeline.locate(pulse + BCR_EFFECT)[1] != CUT_PHASE:
            pulse += 1
        self.pulse, self.restart = pulse, pulse + BCR_EFFECT
        bcr = cocotb.start_soon(bench.bcr(pulse))
        previous = None
        for lead, phase in writes:
            back_to_back = previous is not None and lead == previous + 3
            await self.write_phase(phase, pulse + lead, back_to_back)
            previous = lead
        await bcr

        # the wait can push the first new frames past the leniency the BCR gave the monitors
        lenient = self.restart + 3 * PHASES + MAIN_TO_HEADER + 2 * PHASES
        for monitor in env.monitors:
            monitor.resync(lenient)
        env.delay = self.delay_with(writes[-1][1])

    async def finish(self, landing_bound: int):
        bench, env, run, regs = self.bench, self.env, self.run, self.bench.regs
        await env.until(landing_bound + PHASES * (BCR_DISTURB + CLEAN_AFTER) + MAIN_TO_HEADER
                        + FRAME_WORDS)
        self.end = env.cycle - FRAME_WORDS
        await run.finish()
        run.running = False
        await bench.expect(regs.REG_BCR_ERRORS, 1, what="the moving BCR is one BCR error")
        await bench.expect(regs.REG_IRQ_STATUS, IRQ_BCR_ERROR, mask=IRQ_BCR_ERROR,
                           what="BCR_ERROR event")
        await bench.expect(regs.REG_STATUS, BX_SYNCED, mask=BX_SYNCED, what="still synchronized")
        await bench.expect(regs.REG_DELAY, env.delay.pack(), what="last DELAY write")
        run.run_model()

    # ------------------------------------------------------------------------
    # Timing helpers
    # ------------------------------------------------------------------------
    def bx_at(self, cycle: int) -> int:
        timeline = self.env.timeline
        return timeline.bx(timeline.locate(cycle)[0])

    def read_delay(self, lane: int) -> int:
        delay = self.run.delay
        if lane == OutLane.HALO_LEFT:
            return delay.h_left
        if lane == OutLane.HALO_DOWN:
            return delay.h_down
        return delay.align

    def model_landing(self) -> Optional[int]:
        run = self.run
        offsets = run.result.timeline.offset
        for cycle in range(self.restart - run.origin, len(offsets)):
            if offsets[cycle] == 0:
                return cycle + run.origin
        return None


# ----------------------------------------------------------------------------
# Judge
# ----------------------------------------------------------------------------
def judge_landing(release: ReleaseRun, verdict: Verdict, spec: Optional[int]):
    """First frames after the restart windows, which give the first offset 0."""
    record, pulse = release.record, release.pulse
    seen = {}
    for lane in OutLane:
        first = pulse + LANE_LAST[lane] + 1
        header = record.first_header(lane, first, first + 6 * PHASES)
        seen[lane] = None if header is None else header - LANE_LAG[lane]
    landings = set(seen.values())
    if None in landings or len(landings) != 1:
        by_lane = ", ".join(f"{lane.name} {cycle}" for lane, cycle in seen.items())
        verdict.problems.append(f"first offset 0 after the restart by output lane: {by_lane}")
    verdict.landing = seen[OutLane.MAXIMA]
    if spec is not None and verdict.landing != spec:
        verdict.problems.append(f"first offset 0 after the restart in cycle {verdict.landing}, "
                                f"{verdict.landing - release.restart} cycles after it; the "
                                f"release phase rules give cycle {spec}")


def judge_restart_window(release: ReleaseRun, verdict: Verdict):
    """No whole frame leaves clean while the BCR's windows are open."""
    record, pulse = release.record, release.pulse
    for lane in OutLane:
        for header in range(pulse + RESTART_FIRST, pulse + LANE_LAST[lane] + 1):
            frame = record.good_frame(lane, header)
            if frame is None or frame.ftype == FrameType.IDLE:
                continue
            verdict.add("restart window frames")
            if not frame.degraded:
                verdict.problems.append(f"{lane.name}: clean frame BX {frame.bx} with its header "
                                        f"in cycle {header}, inside the BCR window")


def judge_schedule(release: ReleaseRun, verdict: Verdict):
    """Every frame from the first offset 0 on, at its place, named and flagged as it must be.

    The 32 schedule crossings from the first offset 0 are degraded at every
    point and the ones after them are clean. Each frame names the crossing its
    point reads there.
    """
    record, pulse, landing = release.record, release.pulse, verdict.landing
    for lane in OutLane:
        # nothing between the restart window and the first new header
        for header in range(pulse + LANE_LAST[lane] + 1, landing + LANE_LAG[lane]):
            frame = record.good_frame(lane, header)
            if frame is not None:
                verdict.problems.append(f"{lane.name}: frame BX {frame.bx} with its header in "
                                        f"cycle {header}, before the first new schedule crossing")
        crossing = 0
        while landing + LANE_LAG[lane] + PHASES * crossing <= release.end:
            start = landing + PHASES * crossing
            header = start + LANE_LAG[lane]
            frame = record.good_frame(lane, header)
            flagged = crossing < BCR_DISTURB
            want_bx = (release.bx_at(start) - release.read_delay(lane)) % ORBIT
            if frame is None:
                verdict.problems.append(f"{lane.name}: no whole frame with its header in cycle "
                                        f"{header}, schedule crossing {crossing} after the move")
            elif frame.bx != want_bx or bool(frame.degraded) != flagged:
                verdict.problems.append(f"{lane.name}, cycle {header}: BX {frame.bx} degraded "
                                        f"{frame.degraded}, expected BX {want_bx} degraded "
                                        f"{int(flagged)}")
            else:
                verdict.add("window frames" if flagged else "clean frames after the window")
            crossing += 1

        # the monitor saw no other frame once its leniency ended
        due = {landing + LANE_LAG[lane] + PHASES * step for step in range(crossing)}
        for item in release.env.monitors[lane].frames:
            if pulse + LANE_LAST[lane] < item.cycle <= release.end and item.cycle not in due:
                verdict.problems.append(f"{lane.name}: frame BX {item.frame.bx} in cycle "
                                        f"{item.cycle}, outside the schedule")


def judge_before(release: ReleaseRun, verdict: Verdict):
    """Frames that left before the BCR's windows open are clean and equal to the model."""
    run, pulse = release.run, release.pulse
    first = pulse - PHASES * BEFORE
    for lane in OutLane:
        compared = 0
        for frame in run.result.frames[lane]:
            header = frame.header_cycle + run.origin
            if not first <= header < pulse + RESTART_FIRST:
                continue
            words, whole = release.record.frame(lane, header)
            if frame.degraded or not whole or words != frame.words:
                verdict.problems.append(f"{lane.name}, cycle {header}: before the BCR, model "
                                        f"degraded {int(frame.degraded)}, frame "
                                        f"{'equal' if words == frame.words else 'differs'}")
            compared += 1
        if compared < BEFORE - 1:
            verdict.problems.append(f"{lane.name}: only {compared} frames compared before the BCR")
        verdict.add("frames before the BCR", compared)


def judge_valid(release: ReleaseRun, verdict: Verdict):
    """out_valid stays high on every lane once frames flow (section 10.2)."""
    low = [cycle for cycle in range(release.pulse - PHASES * BEFORE, release.end + FRAME_WORDS)
           if release.record.cycles.get(cycle, (0, 0))[0] != ALL_LANES]
    if low:
        verdict.problems.append(f"out_valid not high on every lane in {len(low)} cycles, "
                                f"first {low[:4]}")


def judge_model(release: ReleaseRun, verdict: Verdict):
    """Every frame after the restart windows equal to the model, in both directions."""
    run = release.run
    received = [{item.cycle: item.words for item in monitor.frames}
                for monitor in release.env.monitors]
    for lane in OutLane:
        first = release.pulse + LANE_LAST[lane] + 1
        want = {frame.header_cycle + run.origin: frame for frame in run.result.frames[lane]
                if first <= frame.header_cycle + run.origin <= release.end}
        for header, frame in sorted(want.items()):
            words, whole = release.record.frame(lane, header)
            if not whole or words != frame.words:
                verdict.problems.append(f"{lane.name}, cycle {header}: differs from the model "
                                        f"frame BX {frame.bx} degraded {int(frame.degraded)}")
            else:
                verdict.add("frames equal to the model")
        for header in received[lane]:
            if first <= header <= release.end and header not in want:
                verdict.problems.append(f"{lane.name}: frame in cycle {header}, none in the model")


def judge_content(release: ReleaseRun, verdict: Verdict):
    """Clean frames after the window carry what their crossing's own inputs give."""
    first = verdict.landing + PHASES * BCR_DISTURB
    for lane in OutLane:
        for item in release.env.monitors[lane].frames:
            if not first <= item.cycle <= release.end or item.frame.degraded:
                continue
            if as_sent(release.run, lane, item) != item.words:
                verdict.problems.append(f"{lane.name}, cycle {item.cycle}: clean frame BX "
                                        f"{item.frame.bx} differs from its crossing's data")
            else:
                verdict.add("clean frames equal to their data")


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
async def release_after_bcr(dut, name: str):
    bench = await started(dut)
    release = ReleaseRun(bench, bench.seed * SEED_STRIDE + list(CASES).index(name))
    env = release.env
    await release.start()
    await release.bcr_and_writes(CASES[name])

    spec = spec_landing(release.restart, OLD_PHASE, release.writes)
    bound = spec if spec is not None else release.restart + 3 * PHASES
    await release.finish(bound)

    verdict = Verdict()
    judge_landing(release, verdict, spec)
    model = release.model_landing()
    timing = (f"BCR in cycle {release.pulse}, restart {release.restart}, writes "
              f"{[(cycle - release.pulse, phase) for cycle, phase in release.writes]}, first "
              f"offset 0 in cycle {verdict.landing} (restart + "
              f"{None if verdict.landing is None else verdict.landing - release.restart}), "
              f"section 5.4 {spec}, model {model}")
    dut._log.info(timing)
    if verdict.landing is not None:
        judge_restart_window(release, verdict)
        judge_schedule(release, verdict)
        judge_before(release, verdict)
        judge_valid(release, verdict)
        judge_content(release, verdict)

        # The model is the reference only where it lands on the same offset 0. Where it
        # does not, the frames after the window are judged by their own data alone.
        if model == verdict.landing:
            judge_model(release, verdict)
        elif spec is None:
            dut._log.info(f"no rule places the first offset 0 after a write {timing}")
        else:
            dut._log.info(f"the model leaves section 5.4 here, so its frames are not compared: "
                          f"{timing}")
    dut._log.info(f"{name}: {verdict.counts}")

    for text in verdict.problems[:40]:
        bench.note(f"{name}: {text}")
    for cycle, text in env.monitor_errors()[:12]:
        bench.note(f"{name}: monitor, cycle {cycle}: {text}")
    least = 2 * CLEAN_AFTER
    bench.check(verdict.counts.get("clean frames after the window", 0) >= least
                and verdict.counts.get("window frames", 0) >= 4 * BCR_DISTURB,
                f"{name}: too few frames judged, {verdict.counts}")
    bench.finish()


@cocotb.test()
async def write_1_after_bcr(dut):
    """RELEASE_PHASE 9 to 4, completing one cycle after a BCR error, before its restart."""
    await release_after_bcr(dut, "write_1_after_bcr")


@cocotb.test()
async def write_3_after_bcr(dut):
    """RELEASE_PHASE 9 to 0, completing in the restart cycle of a BCR error."""
    await release_after_bcr(dut, "write_3_after_bcr")


@cocotb.test()
async def write_6_after_bcr(dut):
    """RELEASE_PHASE 9 to 5, completing six cycles after a BCR error."""
    await release_after_bcr(dut, "write_6_after_bcr")


@cocotb.test()
async def write_9_after_bcr(dut):
    """RELEASE_PHASE 9 to 8, completing nine cycles after a BCR error, at offset 7."""
    await release_after_bcr(dut, "write_9_after_bcr")


@cocotb.test()
async def two_writes_in_crossing(dut):
    """Two RELEASE_PHASE writes back to back in the crossing a BCR error entered."""
    await release_after_bcr(dut, "two_writes_in_crossing")


@cocotb.test()
async def two_writes_into_wait(dut):
    """A RELEASE_PHASE write at offset 7 after a BCR error, then one back to back in its wait."""
    await release_after_bcr(dut, "two_writes_into_wait")


# ----------------------------------------------------------------------------
# The landing rule on its own
# ----------------------------------------------------------------------------
def test_landing_single_write():
    # restart in cycle 100 at release phase 9 enters at offset 1, offset 9 in cycle 108
    assert spec_landing(100, 9, [(103, 0)]) == 110
    assert spec_landing(100, 9, [(106, 8)]) == 118
    assert spec_landing(100, 9, []) == 109


def test_landing_second_write_in_wait():
    # the wait to phase 3 ends in cycle 113, and a write in 109 moves it to phase 0
    assert spec_landing(100, 9, [(106, 3), (109, 0)]) == 120
    assert spec_landing(100, 9, [(103, 2), (106, 6)]) == 116


def test_landing_write_before_restart():
    assert spec_landing(100, 9, [(98, 4)]) is None


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = list(CASES)


@pytest.mark.parametrize("testcase", TESTS)
def test_bcr_release_write(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

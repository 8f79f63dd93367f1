# ============================================================================
# test_epoch_bcr.py : epoch ring across BCRs that move the timeline
# ============================================================================
import random
from collections import defaultdict
from typing import Dict, List

import cocotb
import pytest

import sim
from model import frames
from model.chip import ChipModel, Commit
from model.config import BankConfig
from model.frames import Mode, OutLane
from model.lanepath import (BCR_EFFECT, CHECK_OFFSET, NUM_LANES, OUT_AFTER_CHECK, PHASES, SLOTS,
                            SetupWrite)
from tb.cases import seed_of
from tb.env import Delay, model_inputs
from test_lane_path import ECAL_LANES, LanePath, Plan, delays_for, restart_skip
from test_registers import ARM, ARMED, EPOCH_SHIFT, SHADOW_FREE

ORBIT          = 64
RELEASE_PHASE  = 6
EPOCH_MASK     = 0xF
FREE_TIMEOUT   = 80 * PHASES
POINT_LANES    = {"left": OutLane.HALO_LEFT, "down": OutLane.HALO_DOWN, "main": OutLane.MAXIMA}


# ----------------------------------------------------------------------------
# Run with commits and BCRs
# ----------------------------------------------------------------------------
class EpochRun(LanePath):
    """ECAL chip whose banks differ in every commit, driven through BCRs."""

    def __init__(self, dut, plan: Plan):
        super().__init__(dut, plan)
        rng = random.Random(plan.seed)
        self.lane_ids = [[0, 0, 0, 0]] + [rng.sample(range(32), 4) for _ in range(EPOCH_MASK)]
        self.commits: List[Commit] = []
        self.offset_writes: List[tuple] = []
        self.skip_bcrs: List[int] = []
        self.refusals: List[str] = []

    def bank_of(self, count: int) -> BankConfig:
        if count == 0:
            return BankConfig()
        return BankConfig(chip_mode=Mode.ECAL, cluster3=count % 2, fraction=(11 * count) % 64,
                          polarity=(count // 2) % 2, out_lane_id=list(self.lane_ids[count]),
                          lane_enable=sum(1 << lane for lane in ECAL_LANES))

    # ------------------------------------------------------------------------
    # Timeline
    # ------------------------------------------------------------------------
    def crossing_after(self, cycles: int) -> int:
        return self.env.timeline.locate(self.env.cycle + cycles)[0]

    async def move_offset(self, offset: int):
        """BCR_OFFSET for the next BCR, which the senders follow too."""
        await self.env.set_orbit(offset=offset)
        self.offset_writes.append((self.env.cycle, offset))

    async def bcr_at(self, cycle: int) -> int:
        """BCR whose restart follows ``cycle``, the last cycle of the crossing it cuts.

        One that cuts a crossing before its release phase skips a ring entry.
        Returns the cycle of the restart.
        """
        if self.env.timeline.locate(cycle)[1] < RELEASE_PHASE:
            self.skip_bcrs.append(cycle)
        await self.restart_at(cycle + 1)
        return cycle + 1

    # ------------------------------------------------------------------------
    # Commits
    # ------------------------------------------------------------------------
    async def wait_free(self, what: str):
        env = self.env
        limit = env.cycle + FREE_TIMEOUT
        while env.cycle < limit:
            status = await env.read(self.regs.REG_STATUS)
            if status & (SHADOW_FREE | ARMED) == SHADOW_FREE:
                return
        raise AssertionError(f"shadow bank not free {FREE_TIMEOUT} cycles after {what}")

    async def put(self, address: int, value: int):
        """Write that must be taken. A refusal is recorded and the write made again."""
        for _ in range(4):
            if not (await self.env.access(address, value))[1]:
                return
            self.refusals.append(f"write of 0x{value:x} to 0x{address:04x} refused in cycle "
                                 f"{self.env.cycle} after STATUS showed the shadow bank free")
            await self.wait_free("a refused write")
        raise AssertionError("\n".join(self.refusals))

    async def arm(self, count: int, commit_bx: int):
        """Fill the shadow bank with the settings of commit ``count`` and arm it."""
        env, regs = self.env, self.regs
        bank = self.bank_of(count)
        mode = bank.chip_mode | bank.cluster3 << 2 | bank.erase << 3 | bank.polarity << 4
        await self.put(self.shadow(regs.BK_MODE), mode)
        await self.put(self.shadow(regs.BK_FRACTION), bank.fraction)
        await self.put(self.shadow(regs.BK_LANE_ENABLE), bank.lane_enable)
        await self.put(self.shadow(regs.BK_OUT_LANE_ID),
                       sum(value << (8 * index) for index, value in enumerate(bank.out_lane_id)))
        await self.put(regs.REG_COMMIT_BX, commit_bx)
        await self.put(regs.REG_CONTROL, ARM)
        self.commits.append(Commit(arm_cycle=env.cycle, commit_bx=commit_bx))

    # ------------------------------------------------------------------------
    # Model and checks
    # ------------------------------------------------------------------------
    def run_epoch_model(self):
        self.origin = self.find_origin()
        words, valid, bcr = model_inputs(self.pins, self.origin, max(self.pins))
        commits = [Commit(arm_cycle=self.model_cycle(commit.arm_cycle),
                          commit_bx=commit.commit_bx) for commit in self.commits]
        writes = [SetupWrite(cycle=self.model_cycle(cycle), bcr_offset=offset)
                  for cycle, offset in self.offset_writes]
        banks = {count: self.bank_of(count) for count in range(len(self.commits) + 1)}
        model = ChipModel(self.setup_config(), banks, commits)
        self.result = model.run(words, valid, bcr, setup_writes=writes)
        return self.result

    def frames_by_crossing(self) -> Dict[int, dict]:
        """Whole frames at the pins per crossing, counted without wrap, and read point."""
        timeline = self.result.timeline
        counted, count = [], 0
        for t in range(timeline.cycles):
            if t and timeline.seq[t] != timeline.seq[t - 1]:
                count += (timeline.seq[t] - timeline.seq[t - 1]) % SLOTS
            counted.append(count)
        delay = {"left": self.plan.delay.h_left, "down": self.plan.delay.h_down,
                 "main": self.plan.delay.align}

        crossings = defaultdict(dict)
        last = len(timeline.phase) - frames.FRAME_WORDS
        for point, releases in self.result.releases.items():
            for rel in releases:
                entry = rel.check_cycle - CHECK_OFFSET[point]
                header = rel.check_cycle + OUT_AFTER_CHECK[point]
                crossing = counted[entry] - delay[point]
                record = {"entry": entry, "header": header, "frame": None}
                if header <= last:
                    words, present = self.out_words(int(POINT_LANES[point]), header)
                    parsed = frames.parse_frame(words)
                    if all(present) and parsed.ok:
                        record["frame"] = parsed.frame
                crossings[crossing][point] = record
        return crossings

    def expected_epoch(self, crossings: Dict[int, dict], crossing: int) -> int:
        """Commits fired up to the left read of a crossing, or before the entry that skipped it."""
        fires = self.result.commit_cycles
        points = crossings[crossing]
        if "left" in points:
            entry = points["left"]["entry"]
            return sum(1 for fire in fires if fire <= entry)
        later = [crossings[other]["left"]["entry"] for other in crossings
                 if other > crossing and "left" in crossings[other]]
        entry = min(later)
        return sum(1 for fire in fires if fire < entry)

    def check_epochs(self) -> List[str]:
        """Every whole frame reports its crossing's epoch and carries that bank's lane ID."""
        crossings = self.frames_by_crossing()
        first = min(crossings) + self.plan.delay.align
        last_left = max(crossing for crossing, points in crossings.items() if "left" in points)
        errors, skipped, checked, cut = [], 0, 0, 0
        last_header = len(self.result.timeline.phase) - frames.FRAME_WORDS
        for crossing in sorted(crossings):
            if not first <= crossing < last_left:
                continue
            points = crossings[crossing]
            if "left" not in points:
                skipped += 1
            want = self.expected_epoch(crossings, crossing)
            seen = {}
            for point, record in points.items():
                frame = record["frame"]
                if frame is None:
                    # a frame may be missing only where a restart cuts it
                    if record["header"] > last_header or self._skipped(record["header"]):
                        cut += 1
                    else:
                        errors.append(f"crossing {crossing} at the {point} point: no whole frame "
                                      f"with its header in cycle "
                                      f"{self.env_cycle(record['header'])}")
                    continue
                checked += 1
                lane = POINT_LANES[point]
                seen[point] = frame.epoch
                lane_id = self.lane_ids[frame.epoch][int(lane)]
                if frame.epoch != want & EPOCH_MASK or frame.lane_id != lane_id:
                    errors.append(f"crossing {crossing} at the {point} point (offset 0 in cycle "
                                  f"{self.env_cycle(record['entry'])}): epoch "
                                  f"{frame.epoch}, lane ID {frame.lane_id}, expected epoch "
                                  f"{want & EPOCH_MASK}, lane ID {self.lane_ids[want][int(lane)]}"
                                  + (", left point skipped it" if "left" not in points else ""))
            if len(set(seen.values())) > 1:
                errors.append(f"crossing {crossing} mixes epochs {seen}")
        if skipped < len(self.skip_bcrs):
            errors.append(f"{skipped} crossings skipped by the left point, "
                          f"{len(self.skip_bcrs)} BCRs made to skip one")
        self.dut._log.info(f"{checked} frames of crossings {first} to {last_left - 1} checked, "
                           f"{cut} cut by a restart, {skipped} crossings skipped by the left point")
        return errors


# ----------------------------------------------------------------------------
# Test
# ----------------------------------------------------------------------------
def epoch_plan(seed: int) -> Plan:
    rng = random.Random(seed)
    latencies = [rng.randrange(0, 20) for _ in range(NUM_LANES)]
    remap = list(range(NUM_LANES))
    delay = delays_for(latencies, remap, RELEASE_PHASE)
    align = max(delay.align, delay.h_left + 5)
    delay = Delay(h_left=delay.h_left, h_down=delay.h_down, align=align, phase=RELEASE_PHASE)
    return Plan(seed=seed, orbit=ORBIT, bcr_offset=5, delay=delay, latencies=latencies,
                remap=remap, out_lane_id=[0, 0, 0, 0])


@cocotb.test()
async def bcr_moves_under_commits(dut):
    """BCRs in many phases and by many BX IDs while commits are armed, firing and in flight."""
    seed = seed_of("test_epoch_bcr", "bcr_moves_under_commits")
    rng = random.Random(seed)
    plan = epoch_plan(seed)
    run = EpochRun(dut, plan)
    env = run.env
    await run.start()
    h_left = plan.delay.h_left

    # first BCR, cutting the crossing after phase 2 so that it skips an entry
    origin = run.last_reset() + 3
    due = env.cycle + 3 + BCR_EFFECT
    due += (origin + 2 - due) % PHASES
    await run.restart_at(due + 1)
    run.skip_bcrs.append(due)
    run.base = env.timeline.locate(due + 1)[0]
    env.serializer.start(run.base)
    count = 0

    async def commit_then_bcr(phases, offset: int, gap: int = 1):
        """Commit, then BCRs from the crossing after the fire, old crossings still in flight.

        Each further BCR cuts the crossing that the one before started after
        the given phase, which must leave it at least two cycles.
        """
        nonlocal count
        await run.wait_free(f"commit {count}")
        await run.move_offset(offset)
        crossing = run.crossing_after(40)
        count += 1
        await run.arm(count, env.timeline.bx(crossing))
        start = env.timeline.start(crossing + h_left + gap)
        for phase in phases:
            start = await run.bcr_at(start + phase)

    async def bcr_then_commit(phase: int, offset: int, after: int):
        """Armed commit whose BX comes ``after`` crossings past a BCR."""
        nonlocal count
        await run.wait_free(f"commit {count}")
        await run.move_offset(offset)
        count += 1
        await run.arm(count, (offset + after - h_left) % ORBIT)
        await run.bcr_at(env.timeline.start(run.crossing_after(2 * PHASES)) + phase)

    # first commit, then a fire with crossings in flight for each skipping phase
    await run.wait_free("reset")
    count += 1
    crossing = run.crossing_after(40)
    await run.arm(count, env.timeline.bx(crossing))
    for phase in range(RELEASE_PHASE):
        moved = (env.timeline.bx(run.crossing_after(0)) + rng.randrange(2, ORBIT - 2)) % ORBIT
        await commit_then_bcr([phase], moved, gap=1 + phase % 2)

    # armed across the BCR, firing in the first entry after it and a few later
    for after in (0, 3):
        moved = (env.timeline.bx(run.crossing_after(0)) + 32) % ORBIT
        await bcr_then_commit(rng.randrange(RELEASE_PHASE), moved, after)

    # two BCRs in a row, each stepping the sequence again
    for phases in ([2, 1], [5, 1]):
        await commit_then_bcr(phases, (env.timeline.bx(run.crossing_after(0)) + 17) % ORBIT)

    # a BCR that skips nothing, with the old crossings still in flight
    await commit_then_bcr([RELEASE_PHASE + 2], (env.timeline.bx(run.crossing_after(0)) + 9) % ORBIT)

    await run.wait_free(f"commit {count}")
    await env.cycles(PHASES * (plan.delay.align + 4))
    await run.finish()
    status = await env.read(run.regs.REG_STATUS)

    run.run_epoch_model()
    timeline = run.result.timeline
    for error in timeline.bcr_errors:
        run.skip_windows.append(restart_skip(timeline, error))
    errors = run.refusals + run.check_epochs() + run.compare() + run.check_counters()
    dut._log.info(f"frames compared with the model per output lane: {run.compared}")
    if len(run.result.commit_cycles) != count:
        errors.append(f"the model fired {len(run.result.commit_cycles)} commits, {count} armed")
    if (status >> EPOCH_SHIFT) & EPOCH_MASK != count & EPOCH_MASK:
        errors.append(f"STATUS 0x{status:08x} after {count} commits")
    assert not errors, "\n".join(errors[:12])


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [
    "bcr_moves_under_commits",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_epoch_bcr(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

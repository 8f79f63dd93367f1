# ============================================================================
# test_parity_meet.py : PID and HCAL parity errors meeting at a restart
# ============================================================================
from dataclasses import dataclass
from typing import Dict, List, Optional

import cocotb
import numpy as np
import pytest

import sim
from model import cluster, frames, hcal, showers
from model.config import BankConfig
from model.frames import Frame, FrameType, Mode, OutLane
from model.lanepath import SetupWrite
from tb.cases import seed_of
from tb.env import BCR_EFFECT
from test_commit_traffic import FRAME_WORDS, used_mask
from test_lane_path import delays_for
from test_registers import (ARMED, IRQ_BCR_ERROR, IRQ_COMMIT, IRQ_PARITY, MAIN_TO_HEADER,
                            NUM_LANES, PHASES, SHADOW_FREE, started)
from test_silent_frames import ParityRun

MODULE          = "test_parity_meet"
ORBIT           = 1000
OFFSET          = 0
POOL            = 23
LEAD            = 3
ECAL_ET         = 200
PID_BAD         = range(240, 256)
VALID           = 1
PLAIN           = PHASES
PS_LANE_TOP     = 22
IN_FLIGHT       = FRAME_WORDS - 1 - BCR_EFFECT
MAIN_LAST       = 34
HALO_LAST       = 16
STATUS_LUT_BANK = 0x1F
WORD            = 0xFFFFFFFF

# Blocks whose reads fail on either side of the mode change, as (first, second,
# gap). At a plain mode change irq rises 16 + 2p cycles after a crossing's main
# release check for a PID error in block pair p, and 18 + b cycles after it for
# an HCAL error in block b, so the two would arrive together at the gap given if
# the crossing cut by the restart made every read. Each is swept one gap either
# side.
HCAL_FIRST = [(gap - 2, 0, gap) for gap in range(2, PLAIN)] + [(1, 2, 1)]
ECAL_FIRST = [(6, 4 - gap, gap) for gap in range(1, 5)]


# ----------------------------------------------------------------------------
# Cases
# ----------------------------------------------------------------------------
@dataclass
class Case:
    """One mode change with a restart between the last crossing of the old mode and the
    first of the new, each crossing with at most one marked block."""

    first_mode: int
    gap: int
    first_block: Optional[int]
    second_block: Optional[int]
    group: Optional[int] = None
    cleared: int = 0
    second: int = 0
    first_check: int = 0
    second_check: int = 0
    bcr: Optional[int] = None
    status: int = 0
    irq_status: int = 0
    irq_high: int = 0
    irq_rise: Optional[int] = None

    @property
    def label(self) -> str:
        return (f"{Mode(self.first_mode).name} first, gap {self.gap}, blocks "
                f"{self.first_block}/{self.second_block}")

    def arrival(self, check: int) -> Optional[int]:
        return None if self.irq_rise is None else self.irq_rise - check


def sweep_cases() -> List[Case]:
    """First-only, second-only and both marked, per gap, with the mode changes alternating."""
    wanted = {Mode.HCAL: [], Mode.ECAL: []}
    group = 0
    for mode, combos in ((Mode.HCAL, HCAL_FIRST), (Mode.ECAL, ECAL_FIRST)):
        for first, second, meet in combos:
            for gap in (meet - 1, meet, meet + 1):
                if 1 <= gap <= PLAIN:
                    for variant in ((first, None), (None, second), (first, second)):
                        wanted[mode].append(Case(mode, gap, *variant, group=group))
                    group += 1
    cases = []
    mode = Mode.HCAL
    while wanted[Mode.HCAL] or wanted[Mode.ECAL]:
        cases.append(wanted[mode].pop(0) if wanted[mode] else Case(mode, PLAIN, None, None))
        mode = Mode.ECAL if mode == Mode.HCAL else Mode.HCAL
    return cases


# ----------------------------------------------------------------------------
# Banks
# ----------------------------------------------------------------------------
def meet_banks(rng: np.random.Generator):
    """HCAL and ECAL banks whose bad entries are read only where a block is marked."""
    lane_ids = [int(value) for value in rng.integers(0, 32, 4)]
    hcal_bank = BankConfig(chip_mode=Mode.HCAL, lane_enable=used_mask(Mode.HCAL),
                           out_lane_id=lane_ids)
    hcal_bank.route = [[word // hcal.QUADRANTS, None, None, None]
                       for word in range(hcal.BLOCKS * hcal.QUADRANTS)]
    hcal_bank.hcal_lut = [[0xFFFFFFFF] * hcal.LUT_ROWS for _ in range(hcal.SLOTS)]
    hcal_bank.hcal_parity_bad = [[slot == 0] * hcal.LUT_ROWS for slot in range(hcal.SLOTS)]

    # every good entry gives a flag, so a read that fails shows as flags 0
    ecal_bank = BankConfig(chip_mode=Mode.ECAL, lane_enable=used_mask(Mode.ECAL),
                           out_lane_id=list(reversed(lane_ids)))
    ecal_bank.pid_lut = [int(value) for value in rng.integers(1, 4, 256)]
    ecal_bank.pid_parity_bad = [entry in PID_BAD for entry in range(256)]
    return hcal_bank, ecal_bank


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
class MeetRun(ParityRun):
    """Every tower lit on every crossing, each lane sending the type of its crossing's mode.

    A marked ECAL crossing sets the preshower and bi-pad bits of the four cells
    of one block maximum, which then reads PID entry 0xFF. A marked HCAL
    crossing gives one ECAL maximum a nonzero ET, so only the block routed to it
    looks up the match LUT, whose slot 0 holds bad parity in every row.
    """

    def __init__(self, bench, seed: int):
        super().__init__(bench, Mode.ECAL, seed, ORBIT, OFFSET, natural_bcr=False)

        # one spare crossing keeps every frame of a crossing read up to nine cycles early
        self.delay = delays_for(self.latencies, list(range(NUM_LANES)), 0, slack=1)
        self.images = [showers.full_image(self.rng) for _ in range(POOL)]
        self.hcal_bank, self.ecal_bank = meet_banks(self.rng)
        self.modes = [(0, Mode.HCAL)]
        self.marks: Dict[int, int] = {}
        self.cache = {}
        self.outputs = {}
        bench.env.add_sampler(self.sample_outputs)

    def sample_outputs(self, cycle: int):
        dut = self.env.dut
        valid = dut.out_valid.value.to_unsigned()
        data = dut.out_data.value.to_unsigned()
        self.outputs[cycle] = [((valid >> lane) & 1, (data >> (32 * lane)) & frames.WORD_MASK)
                               for lane in OutLane]

    def mode_of(self, crossing: int) -> int:
        return [mode for first, mode in self.modes if first <= crossing][-1]

    # ------------------------------------------------------------------------
    # Lane payloads
    # ------------------------------------------------------------------------
    @staticmethod
    def anchor(towers: np.ndarray, block: int):
        joined = np.ones((cluster.ROWS, cluster.COLS), dtype=np.int64)
        sums, _ = cluster.sums_2x2(towers, joined, joined)
        _, address = cluster.block_maxima(sums, joined.astype(bool))[block]
        return cluster.tower_of(block, address)

    def payloads(self, crossing: int, mode: int) -> List[List[int]]:
        block = self.marks.get(crossing)
        key = (crossing, mode, block)
        if key in self.cache:
            return self.cache[key]
        towers = self.images[crossing % POOL]
        lanes = showers.tower_payloads(towers)

        if mode == Mode.ECAL:
            preshower = np.zeros((cluster.PS_ROWS, cluster.PS_COLS), dtype=np.int64)
            bipad = np.zeros_like(preshower)
            if block is not None:
                column, row = self.anchor(towers, block)
                for x, y in ((column, row), (column + 1, row), (column, row + 1),
                             (column + 1, row + 1)):
                    preshower[y, x + 1] = 1
                    bipad[y, x + 1] = 1
            lanes += showers.preshower_payloads(preshower, bipad)
        else:
            ecal = [[0] * 8 for _ in range(hcal.ECAL_LANES)]
            if block is not None:
                ecal[0][block] = ECAL_ET | int(self.rng.integers(0, 64)) << 10
            lanes += ecal + [[0] * 8]
        lanes.append([0] * 8)
        self.cache[key] = lanes
        return lanes

    def source(self, lane: int, crossing: int, bx: int) -> Optional[Frame]:
        mode = self.mode_of(crossing)

        # lane 22 keeps sending in HCAL mode, where it is ignored, so that its
        # receiver is locked when the next ECAL crossing comes
        kind = FrameType.PRESHOWER if lane == PS_LANE_TOP else frames.input_type(mode, lane)
        if kind is None:
            return None
        return Frame(bx=bx, lane_id=lane, ftype=kind, payload=self.payloads(crossing, mode)[lane])

    # ------------------------------------------------------------------------
    # One case
    # ------------------------------------------------------------------------
    async def clear_parity(self, case: Case):
        bench, regs = self.bench, self.regs
        await bench.put(regs.REG_PARITY_STATUS, VALID, what="PARITY_STATUS clear")
        await bench.put(regs.REG_IRQ_STATUS, IRQ_PARITY, what="IRQ_STATUS.PARITY clear")
        await bench.expect(regs.REG_PARITY_STATUS, 0, what="after the clear")
        case.cleared = self.env.cycle
        bench.check(bench.irq_trace.get(case.cleared) == 0,
                    f"{case.label}: irq high in cycle {case.cleared} after the clears")

    async def restart(self, case: Case):
        """BCR keeping the BX ID that starts the second crossing's read ``gap`` cycles after
        the first's."""
        bench, env, regs = self.bench, self.env, self.regs
        schedule = case.second - 1 + self.delay.align
        following = (env.timeline.bx(schedule) + 1) % self.orbit
        access = await bench.put(regs.REG_BCR_OFFSET, following, what="BCR_OFFSET")
        self.setup_writes.append(SetupWrite(access.last, bcr_offset=following))
        env.timeline.offset = following
        case.bcr = await bench.bcr(case.first_check + case.gap - BCR_EFFECT)

    async def run_case(self, case: Case):
        bench, env, regs = self.bench, self.env, self.regs
        await env.until(self.free_at)
        await bench.wait_status(SHADOW_FREE | ARMED, SHADOW_FREE, bench.free_wait(),
                                "shadow bank free")
        await self.clear_parity(case)

        # mode change at a crossing not yet sent
        old = self.mode_of(env.timeline.locate(env.cycle)[0])
        bench.check(old == case.first_mode, f"{case.label}: mode {old} before the change")
        new = Mode.ECAL if old == Mode.HCAL else Mode.HCAL
        bank = self.ecal_bank if new == Mode.ECAL else self.hcal_bank
        await self.write_shadow(bank)
        case.second = env.timeline.locate(env.cycle)[0] + LEAD
        self.modes.append((case.second, new))
        for crossing, block in ((case.second - 1, case.first_block),
                                (case.second, case.second_block)):
            if block is not None:
                self.marks[crossing] = block
        await self.arm(case.second, bank)

        # restart between the two main release checks
        case.first_check = env.timeline.start(case.second - 1 + self.delay.align)
        if case.gap < PLAIN:
            await self.restart(case)
        case.second_check = env.timeline.start(case.second + self.delay.align)
        await env.until(case.second_check + MAIN_TO_HEADER + FRAME_WORDS + 2)

        case.status = (await bench.read(regs.REG_PARITY_STATUS)).data
        access = await bench.read(regs.REG_IRQ_STATUS)
        case.irq_status = access.data
        case.irq_high = bench.irq_trace.get(access.first, 0)
        case.irq_rise = next((cycle for cycle in range(case.cleared + 1, access.first)
                              if bench.irq_trace.get(cycle)), None)


# ----------------------------------------------------------------------------
# Expected status
# ----------------------------------------------------------------------------
def model_error(run: MeetRun, check: int):
    """Reads that fail in the crossing released at ``check``, and the PARITY_STATUS that the
    first of them gives."""
    rel = next(rel for rel in run.result.releases["main"]
               if rel.check_cycle + run.origin == check)
    outcome = cluster.crossing_result(rel.lanes, rel.bank)
    bank = rel.epoch & 1
    if outcome.parity_addresses:
        return len(outcome.parity_addresses), VALID | bank << 4 | outcome.parity_addresses[0] << 8
    error = hcal.first_parity_error(outcome.combined)
    if error is None:
        return 0, 0
    count = sum(len(block.parity) for block in outcome.combined)
    return count, hcal.parity_status(error, bank)


@dataclass
class Tally:
    meetings: int = 0
    first_seen: int = 0
    first_lost: int = 0
    groups: int = 0


def check_single(run: MeetRun, case: Case, check: int, defined: bool) -> Optional[int]:
    """A case with one marked crossing. Returns the arrival offset from ``check``."""
    bench = run.bench
    count, want = model_error(run, check)
    bench.check(count == 1, f"{case.label}: the model has {count} bad reads in the marked "
                "crossing, the stimulus is meant to give one")
    arrival = case.arrival(check)
    header = check + MAIN_TO_HEADER
    if defined:
        bench.check(case.status == want, f"{case.label}: PARITY_STATUS 0x{case.status:08x}, "
                    f"model 0x{want:08x}")
        bench.check(case.irq_rise is not None and case.irq_rise < header,
                    f"{case.label}: irq rose in cycle {case.irq_rise}, the maxima header "
                    f"leaves in cycle {header}")
    elif case.status and case.status != want:
        run.env.dut._log.info(f"{case.label}: cut crossing recorded 0x{case.status:08x}, "
                              f"model of its own data 0x{want:08x}")
    flagged = bool(case.irq_status & IRQ_PARITY)
    bench.check(flagged == bool(case.status & VALID) == bool(case.irq_high)
                == (case.irq_rise is not None),
                f"{case.label}: PARITY_STATUS 0x{case.status:08x}, IRQ_STATUS "
                f"0x{case.irq_status:x}, irq {case.irq_high}, rise {case.irq_rise} disagree")
    return arrival


def check_group(run: MeetRun, first: Case, second: Case, both: Case, tally: Tally):
    """Both marked: the error that arrives first is recorded, and the PID error when both
    arrive in one cycle.

    Arrival times are taken from the first-only and second-only cases with the
    same gap and blocks, counted from each crossing's main release check.
    """
    bench = run.bench
    plain = first.gap == PLAIN
    early = check_single(run, first, first.first_check, defined=plain)
    late = check_single(run, second, second.second_check, defined=True)
    _, early_status = model_error(run, both.first_check)
    _, late_status = model_error(run, both.second_check)
    tally.groups += 1
    if early is None:
        tally.first_lost += 1
    else:
        tally.first_seen += 1

    # expected outcome from the arrival times
    times = {}
    if early is not None:
        times["first"] = both.first_check + early
    if late is not None:
        times["second"] = both.second_check + late
    if not times:
        bench.note(f"{both.label}: neither error reached the status on its own")
        return
    rise = min(times.values())
    if len(times) == 2 and times["first"] == times["second"]:
        tally.meetings += 1
        want = early_status if first.first_mode == Mode.ECAL else late_status
        run.env.dut._log.info(f"{both.label}: both errors arrive in cycle {rise}, "
                              f"PARITY_STATUS 0x{both.status:08x}")
    elif times.get("first") == rise:
        want = early_status
    else:
        want = late_status

    # the address read by a crossing cut by the restart is not defined
    mask = STATUS_LUT_BANK if want == early_status and not plain else WORD
    bench.check(both.status & mask == want & mask,
                f"{both.label}: PARITY_STATUS 0x{both.status:08x}, expected "
                f"0x{want & mask:08x} under mask 0x{mask:x} (arrivals {times})")
    if both.status != want:
        run.env.dut._log.info(f"{both.label}: PARITY_STATUS 0x{both.status:08x}, model of "
                              f"the crossing's own data 0x{want:08x}")
    bench.check(both.irq_rise == rise, f"{both.label}: irq rose in cycle {both.irq_rise}, "
                f"first arrival in cycle {rise}")
    bench.check(bool(both.irq_status & IRQ_PARITY) and both.irq_high,
                f"{both.label}: IRQ_STATUS 0x{both.irq_status:x}, irq {both.irq_high}")


# ----------------------------------------------------------------------------
# Frames outside the restart windows
# ----------------------------------------------------------------------------
def compare_frames(run: MeetRun):
    """Every output word outside the restart windows against the model's frames, both ways.

    A frame whose header leaves in a window, or that is in flight when the
    timeline moves, is left out. Every other cycle must carry the word of a
    model frame.
    """
    env = run.env
    first = env.moves[0] + run.delay.phase + MAIN_TO_HEADER + 2 * PHASES
    last = env.cycle - 2 * FRAME_WORDS
    checked, problems = 0, []
    for lane in OutLane:
        reach = HALO_LAST if lane in (OutLane.HALO_LEFT, OutLane.HALO_DOWN) else MAIN_LAST
        windows = [(bcr - IN_FLIGHT, bcr + reach) for bcr in env.moves[1:]]
        expected, skipped = {}, set()
        for frame in run.result.frames[lane]:
            header = frame.header_cycle + run.origin
            cut = any(begin <= header <= end for begin, end in windows)
            for index, word in enumerate(frame.words):
                if cut:
                    skipped.add(header + index)
                else:
                    expected[header + index] = (word, frame.bx, index)

        for cycle in range(first, last + 1):
            want = expected.get(cycle)
            if want is None and (cycle in skipped
                                 or any(begin <= cycle <= end for begin, end in windows)):
                continue
            checked += 1
            valid, word = run.outputs[cycle][lane]
            if want is None:
                problems.append(f"{lane.name} cycle {cycle}: word 0x{word:08x} valid {valid} "
                                "where the model sends nothing")
            elif not valid or word != want[0]:
                problems.append(f"{lane.name} cycle {cycle}: BX {want[1]} word {want[2]} is "
                                f"0x{word:08x} valid {valid}, model 0x{want[0]:08x}")
    return checked, problems


# ----------------------------------------------------------------------------
# Test
# ----------------------------------------------------------------------------
@cocotb.test()
async def restart_sweep(dut):
    """PID and HCAL parity errors on either side of a mode change, restarts swept across
    the gaps where they can meet."""
    bench = await started(dut)
    regs = bench.regs
    run = MeetRun(bench, seed_of(MODULE, "restart_sweep"))
    await bench.put(regs.REG_IRQ_ENABLE, IRQ_PARITY, what="IRQ_ENABLE")
    await run.start(first_bank=run.hcal_bank)
    cases = sweep_cases()
    for case in cases:
        await run.run_case(case)
    await run.finish()
    run.running = False
    restarts = len(run.env.moves) - 1
    await bench.expect(regs.REG_BCR_ERRORS, restarts, what="one BCR error per restart")
    await bench.expect(regs.REG_IRQ_STATUS, IRQ_BCR_ERROR | IRQ_COMMIT,
                       mask=IRQ_BCR_ERROR | IRQ_COMMIT, what="BCR error and commit events")
    run.run_model()

    # unmarked mode changes record nothing
    for case in cases:
        if case.first_block is None and case.second_block is None:
            bench.check(case.status == 0 and case.irq_rise is None,
                        f"{case.label}: PARITY_STATUS 0x{case.status:08x} with no marked block")

    # each gap's three cases
    tally = Tally()
    groups = {}
    for case in cases:
        if case.group is not None:
            groups.setdefault(case.group, []).append(case)
    for first, second, both in groups.values():
        check_group(run, first, second, both, tally)
    dut._log.info(f"{tally.groups} gaps with both errors, {tally.meetings} meetings, the "
                  f"first crossing's error seen alone in {tally.first_seen} and lost in "
                  f"{tally.first_lost}")
    bench.check(tally.meetings > 0, "no gap made the two errors arrive in one cycle")

    checked, problems = compare_frames(run)
    dut._log.info(f"{checked} output words outside the restart windows compared, "
                  f"{len(problems)} differ")
    for text in problems[:24]:
        bench.note(text)
    bench.check(checked > 0 and not problems, f"{len(problems)} output words differ")
    bench.finish()


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = ["restart_sweep"]


@pytest.mark.parametrize("testcase", TESTS)
def test_parity_meet(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

# ============================================================================
# test_bcr_pair_offsets.py : BCR pairs with BCR_OFFSET rewritten between pulses
# ============================================================================
import random
from dataclasses import dataclass, replace
from typing import Callable, List, Optional, Tuple

import cocotb
import numpy as np
import pytest

import sim
from model.chip import RESTART_MAIN_LAST, ChipModel
from model.config import BankConfig
from model.frames import Mode
from model.lanepath import BCR_DISTURB, BCR_EFFECT, PHASES, SetupWrite
from tb.cases import seed_of
from tb.env import (MAIN_TO_HEADER, RESET_BCR_OFFSET, RESET_ORBIT_LEN, Delay,
                    model_inputs)
from test_bcr_pairs import compare_after_windows
from test_cut_crossing_header import cut_plan
from test_hcal_lut_bcr import PhaseMoveRun, shadow_free
from test_hcal_repeated_bx import combined, match_tables
from test_bcr_sync import SyncRun
from test_lane_path import RESET_SYNC, Plan, at_cycle, restart_flags, restart_skip
from test_registers import Apb

MODULE      = "test_bcr_pair_offsets"
MODE_NAMES  = {Mode.ECAL: "ecal", Mode.HCAL: "hcal", Mode.SELECTOR: "selector"}
OFFSET_LEAD = 20
ARM_LEAD    = 40
SPACING     = 12 * PHASES
LEAST_AFTER = 2
MASS_ALL    = (1 << 31) - 1

# Release phases of each sweep, 0 and 1 being swept by test_bcr_pairs
SWEEPS = {
    Mode.HCAL:     (2, 4, 6, 8),
    Mode.ECAL:     (3, 6, 9),
    Mode.SELECTOR: (2, 5, 8),
}
PAIRS_PER_SWEEP = {Mode.HCAL: 8, Mode.ECAL: 9, Mode.SELECTOR: 9}
CLUSTER3_PHASE  = 6


# ----------------------------------------------------------------------------
# Loaded BX IDs
# ----------------------------------------------------------------------------
@dataclass(frozen=True)
class Kind:
    """BX IDs that the two pulses load.

    ``first(following, orbit)`` gives the first one from the BX ID that would
    follow the crossing it cuts, and ``second(loaded, orbit)`` the second one
    from the first.
    """

    name: str
    first: Callable[[int, int], int]
    second: Callable[[int, int], int]


KINDS = [
    Kind("ahead twice", lambda bx, orbit: (bx + 1) % orbit, lambda bx, orbit: bx),
    Kind("older",      lambda bx, orbit: (bx + 1) % orbit, lambda bx, orbit: (bx - 1) % orbit),
    Kind("older by 2", lambda bx, orbit: (bx + 2) % orbit, lambda bx, orbit: (bx - 2) % orbit),
    Kind("repeat, older", lambda bx, orbit: (bx - 1) % orbit, lambda bx, orbit: (bx - 1) % orbit),
    Kind("repeat twice", lambda bx, orbit: (bx - 1) % orbit, lambda bx, orbit: bx),
    Kind("skip",       lambda bx, orbit: bx,               lambda bx, orbit: (bx + 2) % orbit),
    Kind("in step",    lambda bx, orbit: (bx - 2) % orbit, lambda bx, orbit: (bx + 1) % orbit),
    Kind("wrap",       lambda bx, orbit: orbit - 1,        lambda bx, orbit: 0),
    Kind("wrap back",  lambda bx, orbit: 0,                lambda bx, orbit: orbit - 1),
]


@dataclass
class Pair:
    first: int
    second: int
    loaded: Tuple[int, int]
    written: int
    kind: str
    commit_bx: Optional[int] = None

    def as_sweep(self) -> Tuple[int, int, bool]:
        return self.first, self.second, False


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
class PairRun(PhaseMoveRun):
    """Traffic with BCR_OFFSET written between the pulses of a pair.

    In ECAL mode the pion tag is on with a window that takes every pair, so the
    pion checker sees a tag in most crossings, and ``cluster3`` selects 3x3 mode.
    """

    def __init__(self, dut, plan, env=None, cluster3: bool = False):
        super().__init__(dut, plan, env)
        self.bank_written = False
        self.cluster3 = cluster3

    def bank(self):
        bank = super().bank()
        if self.plan.mode == Mode.ECAL:
            bank.cluster3 = int(self.cluster3)
            bank.pi0_enable = 1
            bank.pi0_mass_hi = MASS_ALL
        return bank

    async def configure(self):
        await super().configure()
        if self.plan.mode != Mode.ECAL:
            return
        regs = self.regs
        await self.env.write(self.shadow(regs.BK_PI0_CTRL), 1 << regs.BK_PI0_CTRL_ENABLE_SHIFT)
        await self.env.write(self.shadow(regs.BK_PI0_MASS_HI), MASS_ALL)

    async def free_bank(self):
        """Wait until the shadow bank is writable, and give it the run's settings once.

        The shadow bank holds the reset values after the first commit and the
        run's settings from the second on, so only the first call writes it.
        """
        await shadow_free(self)
        if not self.bank_written:
            await self.write_bank(self.bank(), previous=BankConfig())
            self.bank_written = True


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
async def offset_pair(run: PairRun, apb: Apb, phase: int, gap: int, kind: Kind, lag: int,
                      commit: Optional[str]) -> Pair:
    """BCR in timer ``phase`` and another ``gap`` cycles later, BCR_OFFSET rewritten between.

    The second write completes ``lag`` cycles after the first pulse (1 to ``gap``),
    so the first pulse samples the old value in its next cycle and the second
    pulse the new one (section 5.1). ``commit`` names the read that a commit armed
    before the pair aims at.
    """
    env, regs = run.env, run.regs
    lead = OFFSET_LEAD + (ARM_LEAD if commit else 0)
    first = env.cycle + lead + 4
    while env.timeline.locate(first)[1] != phase:
        first += 1
    crossing, _ = env.timeline.locate(first + BCR_EFFECT - 1)
    orbit = env.timeline.orbit
    following = (env.timeline.bx(crossing) + 1) % orbit
    loaded_first = kind.first(following, orbit)
    loaded_second = kind.second(loaded_first, orbit)

    # commit for the left point's read of the first or the second restart
    commit_bx = None
    if commit:
        h_left = run.plan.delay.h_left
        aimed = loaded_first if commit == "first" else loaded_second
        commit_bx = (aimed - h_left) % orbit
        await run.arm(commit_bx)
        assert env.cycle + 4 < first - OFFSET_LEAD, "commit armed too late"

    await at_cycle(env, first - OFFSET_LEAD)
    await env.set_orbit(offset=loaded_first)
    run.offset_writes.append((env.cycle, loaded_first))
    assert env.cycle + 2 < first, "BCR_OFFSET written too late"

    done = first + lag
    write = cocotb.start_soon(apb.transfer(True, regs.REG_BCR_OFFSET, loaded_second,
                                           setup=done - 2))
    await run.bcr(first)
    env.timeline.offset = loaded_second
    second = await run.bcr(None if gap == 1 else first + gap)
    access = await write
    assert second == first + gap, f"second BCR in cycle {second}, due {first + gap}"
    assert access.last == done and not access.error, \
        f"BCR_OFFSET write completed in cycle {access.last}, due {done}, PSLVERR {access.error}"
    run.offset_writes.append((done, loaded_second))
    return Pair(first, second, (loaded_first, loaded_second), done, kind.name, commit_bx)


def pair_schedule(release_phase: int, count: int, rng: random.Random, focus: bool):
    """(phase, gap, kind, lag) of each pair, turning through the phases, gaps and kinds.

    The write lag takes both ends of its range in turn, 1 and ``gap``. With
    ``focus`` the sweep opens with one pair in every timer phase that loads one
    BX ID ahead twice, nine cycles apart, which is where a cut crossing's ECAL
    entry and a whole crossing's entry can share a BX ID with other data.
    """
    schedule = []
    if focus:
        for phase in range(PHASES):
            lag = 1 if phase % 2 else PHASES - 1
            schedule.append((phase, PHASES - 1, KINDS[0], lag))
    for index in range(count):
        phase = (3 * index + release_phase) % PHASES
        gap = 1 + (4 * index + release_phase) % (PHASES - 1)
        kind = KINDS[1 + (index + release_phase) % (len(KINDS) - 1)]
        choice = index % 3
        lag = 1 if choice == 0 else gap if choice == 1 else rng.randint(1, gap)
        schedule.append((phase, gap, kind, lag))
    return schedule


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
def loaded_errors(run: PairRun, pairs: List[Pair]) -> List[str]:
    """Each restart of the model starts at the BX ID that the pair meant it to load."""
    timeline = run.result.timeline
    errors = []
    for pair in pairs:
        for pulse, want in zip((pair.first, pair.second), pair.loaded):
            effect = run.model_cycle(pulse) + BCR_EFFECT
            if timeline.bx[effect] != want or timeline.phase[effect] != 0:
                errors.append(f"pulse in cycle {pulse}: model phase {timeline.phase[effect]} "
                              f"BX {timeline.bx[effect]} at the restart, planned BX {want}")
    return errors


def commit_errors(run: PairRun, pairs: List[Pair]) -> List[str]:
    """Every commit armed before a pair fired in the model and at the pins."""
    commits = [pair for pair in pairs if pair.commit_bx is not None]
    fired = len(run.result.commit_cycles)
    errors = []
    if fired != len(commits) + 1:
        errors.append(f"model fired {fired} commits, {len(commits) + 1} were armed")
    armed = run.status["REG_STATUS"] >> run.regs.STATUS_ARMED_SHIFT & 1
    if armed:
        errors.append("a commit is still armed at the end of the run")
    return errors


# ----------------------------------------------------------------------------
# Test body
# ----------------------------------------------------------------------------
async def pair_sweep(dut, mode: int, release_phase: int, commits: bool,
                     previous: Optional[PairRun]) -> Tuple[PairRun, List[str]]:
    name = MODE_NAMES[mode]
    seed = seed_of(MODULE, f"offsets_{name}") + release_phase
    rng = random.Random(seed)
    plan = cut_plan(seed, mode, release_phase)
    if mode == Mode.HCAL:
        # dense match rows, so that most HCAL crossings tell the two entries apart
        plan.route, plan.hcal_lut = match_tables(np.random.default_rng(seed))
    run = PairRun(dut, plan, previous.env if previous else None,
                  cluster3=mode == Mode.ECAL and release_phase == CLUSTER3_PHASE)
    await run.start_after(previous)
    await run.sync()
    env = run.env

    # the first commit goes into the model beside those armed by hand
    run.arms.append((run.arm_cycle, (plan.bcr_offset + run.commit_crossing) % plan.orbit))
    await shadow_free(run)
    apb = Apb(env)

    first_clean = env.cycle + PHASES * (plan.delay.align + 2)
    await env.until(first_clean)
    pairs = []
    schedule = pair_schedule(release_phase, PAIRS_PER_SWEEP[mode], rng, mode == Mode.HCAL)
    for index, (phase, gap, kind, lag) in enumerate(schedule):
        commit = None
        if commits and index % 4 == 1:
            commit = "first" if kind.name.startswith(("older", "repeat")) else "second"
            await run.free_bank()
        pairs.append(await offset_pair(run, apb, phase, gap, kind, lag, commit))
        await env.until(pairs[-1].second + SPACING)
    await env.cycles(PHASES * 4)
    await run.finish()
    run.run_model()

    timeline = run.result.timeline
    pulses = [run.model_cycle(pulse) for pair in pairs for pulse in (pair.first, pair.second)]
    moved = [pulse for pulse in pulses if pulse in timeline.jumps]
    errors = []
    if [run.model_cycle(cycle) for cycle in env.moves[-len(moved):]] != moved:
        errors.append(f"bench moves {env.moves[-len(moved):][:6]}, model moves {moved[:6]}")
    errors += loaded_errors(run, pairs)
    start = run.model_cycle(first_clean)
    compared, after = compare_after_windows(run, [pair.as_sweep() for pair in pairs], start)
    errors += compared + run.check_counters() + restart_flags(run, timeline.jumps)
    errors += [f"APB: {text}" for text in apb.problems]
    if commits:
        errors += commit_errors(run, pairs)
    few = [pairs[index] for index, (count, _) in after.items() if count < LEAST_AFTER]
    if few:
        errors.append(f"{len(few)} pairs are followed by fewer than {LEAST_AFTER} compared "
                      f"maxima frames, first at {few[0]}")
    loaded = sum(count for _, count in after.values())
    dut._log.info("pairs as (kind, BX IDs loaded, maxima frames compared after it, with a "
                  "payload): " + ", ".join(f"({pairs[index].kind}, {pairs[index].loaded}, "
                                           f"{count}, {loaded})"
                                           for index, (count, loaded) in after.items()))
    dut._log.info(f"{name}, RELEASE_PHASE {release_phase}: {len(pairs)} pairs, kinds "
                  f"{[pair.kind for pair in pairs]}, frames compared per output lane "
                  f"{run.compared}, {loaded} maxima frames with a payload right after a pair, "
                  f"{len(errors)} errors")
    return run, [f"RELEASE_PHASE {release_phase}: {error}" for error in errors]


async def offsets_in_mode(dut, mode: int, commits: bool):
    previous, errors = None, []
    for release_phase in SWEEPS[mode]:
        previous, found = await pair_sweep(dut, mode, release_phase, commits, previous)
        errors += found
    assert not errors, "\n".join(errors[:16])


@cocotb.test()
async def offsets_hcal(dut):
    """HCAL mode, BCR_OFFSET rewritten between the pulses, RELEASE_PHASE 2 to 9, with commits."""
    await offsets_in_mode(dut, Mode.HCAL, commits=True)


@cocotb.test()
async def offsets_ecal(dut):
    """ECAL mode with the pion tag on, BCR_OFFSET rewritten between the pulses."""
    await offsets_in_mode(dut, Mode.ECAL, commits=False)


@cocotb.test()
async def offsets_selector(dut):
    """Selector mode, BCR_OFFSET rewritten between the pulses."""
    await offsets_in_mode(dut, Mode.SELECTOR, commits=False)


# ----------------------------------------------------------------------------
# Commits between two HCAL banks around the pairs
# ----------------------------------------------------------------------------
BANK_PHASES = (3, 7)
BANK_PAIRS  = [("ahead twice", 9, "first"), ("repeat twice", 4, "first"),
               ("older", 6, "first"), ("ahead twice", 5, "second"),
               ("older by 2", 9, "first"), ("repeat, older", 2, "first"),
               ("in step", 7, "second"), ("wrap back", 3, "first")]


class BankSwapRun(PairRun):
    """HCAL traffic whose commits turn between two banks of other ROUTE and match LUT."""

    def __init__(self, dut, plan, env=None):
        super().__init__(dut, plan, env)
        route, lut = match_tables(np.random.default_rng((plan.seed, 2)))
        self.first_bank = super().bank()
        self.second_bank = replace(self.first_bank, route=route, hcal_lut=lut)
        self.committed = [self.first_bank]

    async def write_next(self):
        """The other bank into the shadow bank, once it is free."""
        await shadow_free(self)
        bank = self.second_bank if len(self.committed) % 2 else self.first_bank
        await self.write_bank(bank, previous=None if self.bank_written else BankConfig())
        self.bank_written = True
        self.committed.append(bank)

    def run_model(self):
        self.origin = self.find_origin()
        words, valid, bcr = model_inputs(self.pins, self.origin, max(self.pins))
        banks = {0: BankConfig()}
        for count, bank in enumerate(self.committed, start=1):
            banks[count] = bank
        writes = [SetupWrite(cycle=self.model_cycle(cycle), bcr_offset=value)
                  for cycle, value in self.offset_writes] + self.sync_setup_writes()
        model = ChipModel(self.setup_config(), banks, self.model_commits())
        self.result = model.run(words, valid, bcr, setup_writes=writes)
        return self.result


def telling_frames(run: BankSwapRun, pairs: List[Pair]) -> int:
    """Main releases after a pair's windows whose HCAL maxima differ between the two banks."""
    ends = [run.model_cycle(pair.second) + RESTART_MAIN_LAST for pair in pairs]
    count = 0
    for rel in run.result.releases["main"]:
        header = rel.check_cycle + MAIN_TO_HEADER
        if not any(end < header <= end + SPACING for end in ends):
            continue
        first = combined(rel.lanes, rel.lanes, run.first_bank)
        count += first != combined(rel.lanes, rel.lanes, run.second_bank)
    return count


async def bank_sweep(dut, release_phase: int, previous: Optional[BankSwapRun]):
    seed = seed_of(MODULE, "commits_hcal") + release_phase
    plan = cut_plan(seed, Mode.HCAL, release_phase)
    plan.route, plan.hcal_lut = match_tables(np.random.default_rng(seed))
    run = BankSwapRun(dut, plan, previous.env if previous else None)
    await run.start_after(previous)
    await run.sync()
    env = run.env
    run.arms.append((run.arm_cycle, (plan.bcr_offset + run.commit_crossing) % plan.orbit))
    apb = Apb(env)
    kinds = {kind.name: kind for kind in KINDS}

    first_clean = env.cycle + PHASES * (plan.delay.align + 2)
    await env.until(first_clean)
    pairs = []
    for index, (name, gap, aim) in enumerate(BANK_PAIRS):
        phase = (release_phase + 3 * index) % PHASES
        lag = 1 if index % 2 else gap
        await run.write_next()
        pair = await offset_pair(run, apb, phase, gap, kinds[name], lag, aim)
        pairs.append(pair)
        await env.until(pair.second + SPACING)
    await env.cycles(PHASES * 4)
    await run.finish()
    run.run_model()

    timeline = run.result.timeline
    errors = loaded_errors(run, pairs)
    compared, _ = compare_after_windows(run, [pair.as_sweep() for pair in pairs],
                                        run.model_cycle(first_clean))
    errors += compared + run.check_counters() + restart_flags(run, timeline.jumps)
    errors += commit_errors(run, pairs) + [f"APB: {text}" for text in apb.problems]
    telling = telling_frames(run, pairs)
    if not telling:
        errors.append("no maxima frame after a pair differs between the two banks")
    dut._log.info(f"RELEASE_PHASE {release_phase}: {len(pairs)} pairs, {len(run.committed)} "
                  f"commits, frames compared per output lane {run.compared}, {telling} "
                  f"maxima frames after a pair that differ between the banks, "
                  f"{len(errors)} errors")
    return run, [f"RELEASE_PHASE {release_phase}: {error}" for error in errors]


@cocotb.test()
async def commits_hcal(dut):
    """HCAL mode, a commit to the other bank armed for a crossing that a BCR pair reads."""
    previous, errors = None, []
    for release_phase in BANK_PHASES:
        previous, found = await bank_sweep(dut, release_phase, previous)
        errors += found
    assert not errors, "\n".join(errors[:16])


# ----------------------------------------------------------------------------
# First BCR after reset followed by a second
# ----------------------------------------------------------------------------
FIRST_PAIR_GAPS = (1, 2, 3, 6, 9)
CLEAN_AFTER     = 6


class FirstPairRun(PairRun):
    """The first BCR after reset and a second one ``gap`` cycles later, both loading the
    same BCR_OFFSET, with the senders started after them."""

    async def sync_pair(self, phase: int, gap: int) -> Tuple[int, int]:
        env, plan, regs = self.env, self.plan, self.regs
        self.sync_offset = (plan.bcr_offset - BCR_DISTURB) % plan.orbit
        await env.set_orbit(offset=self.sync_offset)
        origin = self.last_reset() + 1 + RESET_SYNC
        due = env.cycle + 3
        due += (origin + phase - due) % PHASES
        first = await self.bcr(due)
        second = await self.bcr(None if gap == 1 else first + gap)
        assert second == first + gap, f"second BCR in cycle {second}, due {first + gap}"
        self.first_bcr = first
        self.bcr_cycles = [second + PHASES * BCR_DISTURB]

        # the bench numbers the crossings of the second restart's window below crossing 0
        timeline = env.timeline
        numbered, start, offset = timeline.segments[-1]
        timeline.segments = [(numbered - BCR_DISTURB, start, offset)]
        timeline.segment_orbits = {numbered - BCR_DISTURB: timeline.segment_orbits[numbered]}

        await env.cycles(2)
        await env.set_orbit(offset=plan.bcr_offset)
        self.sync_writes.append((env.cycle, plan.bcr_offset))
        self.base = numbered
        env.serializer.start(self.base)
        await at_cycle(env, self.bcr_cycles[-1])

        first_read = self.effect(0) + plan.delay.phase
        crossing = max(3, -(-(env.cycle + 24 - first_read) // PHASES) - plan.delay.h_left)
        self.commit_crossing = crossing
        await env.write(regs.REG_COMMIT_BX, (plan.bcr_offset + crossing) % plan.orbit)
        await env.write(regs.REG_CONTROL, 1 << regs.CONTROL_ARM_SHIFT)
        self.arm_cycle = env.cycle
        return first, second


async def first_pair_case(dut, gap: int, previous: Optional[FirstPairRun]):
    seed = seed_of(MODULE, "first_pair") + gap
    release_phase = (2 * gap) % PHASES
    plan = cut_plan(seed, Mode.ECAL, release_phase)
    run = FirstPairRun(dut, plan, previous.env if previous else None)
    await run.start_after(previous)
    phase = (3 * gap) % PHASES
    first, second = await run.sync_pair(phase, gap)
    env = run.env
    await env.until(run.schedule_cycle(plan.delay.align + CLEAN_AFTER) + PHASES)
    await run.finish()
    run.run_model()

    # Section 5.1: the first BCR is never an error, the second moves the timeline after
    # BX_SYNCED is set, so it is one
    timeline = run.result.timeline
    pulses = (run.model_cycle(first), run.model_cycle(second))
    errors = []
    if timeline.synced_at != pulses[0] or timeline.bcr_errors != [pulses[1]]:
        errors.append(f"model synchronized at {timeline.synced_at} with BCR errors "
                      f"{timeline.bcr_errors}, pulses {pulses}")
    if run.status["REG_BCR_ERRORS"] != 1:
        errors.append(f"BCR_ERRORS {run.status['REG_BCR_ERRORS']}, expected 1")

    # every frame after the pulses against the model, and the restart flags
    compared, _ = compare_after_windows(run, [(first, second, False)], pulses[1] + BCR_EFFECT)
    errors += compared + run.check_counters() + restart_flags(run, timeline.jumps)
    dut._log.info(f"first BCR in phase {phase}, second {gap} cycles later, RELEASE_PHASE "
                  f"{release_phase}: frames compared per output lane {run.compared}, "
                  f"{len(errors)} errors")
    return run, [f"gap {gap}: {error}" for error in errors]


@cocotb.test()
async def first_pair_ecal(dut):
    """ECAL mode, the first BCR after reset and a second 1 to 9 cycles later."""
    previous, errors = None, []
    for gap in FIRST_PAIR_GAPS:
        previous, found = await first_pair_case(dut, gap, previous)
        errors += found
    assert not errors, "\n".join(errors[:16])


# ----------------------------------------------------------------------------
# Pulses around a reset
# ----------------------------------------------------------------------------
RESET_LOW = 4

# Pulse cycles counted from the first cycle with rst_n low. With RESET_LOW cycles
# low, cycles RESET_LOW and RESET_LOW + 1 synchronize the release and the block
# runs from RESET_LOW + 2.
RESET_CASES = {
    "before and in reset":        (-3, 1),
    "before and in the release":  (-2, RESET_LOW),
    "in the release":             (RESET_LOW + 1,),
    "first running cycle, twice": (RESET_LOW + 2, RESET_LOW + 4),
    "in reset, then running":     (2, RESET_LOW + 3),
}


async def reset_case(dut, name: str, offsets: Tuple[int, ...],
                     previous: Optional[SyncRun]) -> Tuple[SyncRun, List[str]]:
    """BCR pulses around a reset of an idle chip with the reset values of every register.

    The registers are not written after the reset, so the model runs from the
    first cycle out of reset with the reset values and takes only the pulses
    from that cycle on (section 1.1).
    """
    plan = Plan(seed=seed_of(MODULE, "around_reset"), orbit=RESET_ORBIT_LEN,
                bcr_offset=RESET_BCR_OFFSET, delay=Delay())
    run = SyncRun(dut, plan, previous.env if previous else None)
    await run.start_after(previous)
    env = run.env
    start = env.cycle + 3 * PHASES

    async def pulses():
        for offset in offsets:
            await run.bcr(start + offset)

    pulsing = cocotb.start_soon(pulses())
    await env.until(start)
    await env.reset(RESET_LOW)
    await pulsing
    origin = run.last_reset() + 1 + RESET_SYNC
    assert origin == start + RESET_LOW + RESET_SYNC, f"block runs from {origin}"
    await env.until(origin + PHASES * (BCR_DISTURB + 12))
    await run.finish()

    run.origin = origin
    words, valid, bcr = model_inputs(run.pins, origin, max(run.pins))
    run.result = ChipModel(run.setup_config(), {0: BankConfig()}).run(words, valid, bcr)
    timeline = run.result.timeline
    for jump in timeline.jumps:
        run.skip_windows.append(restart_skip(timeline, jump))

    errors = run.compare(since=0)
    regs, status = run.regs, run.status
    synced = status["REG_STATUS"] >> regs.STATUS_BX_SYNCED_SHIFT & 1
    want = (int(timeline.synced_at is not None), len(timeline.bcr_errors))
    if (synced, status["REG_BCR_ERRORS"]) != want:
        errors.append(f"BX_SYNCED and BCR_ERRORS {(synced, status['REG_BCR_ERRORS'])}, "
                      f"model {want}")
    running = [start + offset for offset in offsets if start + offset >= origin]
    if [run.env_cycle(jump) for jump in timeline.jumps] != running[:len(timeline.jumps)] \
            or (running and timeline.synced_at != run.model_cycle(running[0])):
        errors.append(f"model moves {timeline.jumps}, pulses after the release {running}")
    dut._log.info(f"{name}: pulses {[offset for offset in offsets]} from the reset, frames "
                  f"compared per output lane {run.compared}, BX_SYNCED {synced}, BCR_ERRORS "
                  f"{status['REG_BCR_ERRORS']}, {len(errors)} errors")
    return run, [f"{name}: {error}" for error in errors]


@cocotb.test()
async def around_reset(dut):
    """BCR pulses before, in and just after a reset, only those after it acting."""
    previous, errors = None, []
    for name, offsets in RESET_CASES.items():
        previous, found = await reset_case(dut, name, offsets, previous)
        errors += found
    assert not errors, "\n".join(errors[:16])


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = ["offsets_hcal", "offsets_ecal", "offsets_selector", "commits_hcal",
         "first_pair_ecal", "around_reset"]


@pytest.mark.parametrize("testcase", TESTS)
def test_bcr_pair_offsets(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

# ============================================================================
# test_monitor_moves.py : occupancy counts around timeline moves
# ============================================================================
from typing import Dict, List, Optional, Tuple

import cocotb
import numpy as np
import pytest

import sim
from model import cluster, frames, showers, spy
from model.chip import ChipModel, Commit
from model.config import BankConfig, SetupConfig
from model.frames import Mode
from model.lanepath import SetupWrite, Timeline
from tb import spy as access
from tb.cases import seed_of
from tb.env import BCR_EFFECT, Delay, Env, at_cycle, model_inputs
from tb.spy import CLEAR, SNAPSHOT, Pins

TOWER_LANES    = 16
LATENCY        = 5
RESET_SYNC     = 2
PER_CROSSING   = frames.BLOCK_DIM ** 2
PHASES         = frames.PHASES
SETTLE         = 40
STATUS_POLLS   = 60
ARM            = 1
ALIGN_DELAY    = dict(h_left=2, h_down=2, align=3)
WRITE_LEAD     = 8


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
class MoveRun:
    """Tower traffic, monitor strobes and timeline moves, with the pins kept for the model."""

    def __init__(self, dut, seed: int, release_phase: int, threshold: int,
                 mode: Mode = Mode.ECAL, orbit: int = 3564):
        self.dut = dut
        self.env = Env(dut, seed=seed)
        self.rng = np.random.default_rng(seed)
        self.delay = Delay(phase=release_phase, **ALIGN_DELAY)
        self.first_delay = self.delay
        self.threshold = threshold
        self.mode = mode
        self.orbit = orbit
        self.images = {}
        self.pins = {}
        self.access = None
        self.bcr_cycles: List[int] = []
        self.setup_writes: List[Tuple[int, dict]] = []
        self.commits: List[Tuple[int, int, BankConfig]] = []
        self.mon_writes: List[Tuple[int, int]] = []
        self.seen: List[List[int]] = []
        self.write_lag: Dict[int, int] = {}
        self.result = None
        self.origin = None

    # ------------------------------------------------------------------------
    # Stimulus
    # ------------------------------------------------------------------------
    def source(self, lane: int, crossing: int, bx: int):
        if crossing not in self.images:
            image = showers.shower_image(self.rng, showers=int(self.rng.integers(2, 8)))
            self.images[crossing] = showers.crossing_payloads(image)
        return frames.Frame(bx=bx, lane_id=lane, ftype=frames.input_type(self.mode, lane),
                            payload=self.images[crossing][lane])

    def _sample(self, cycle: int):
        dut = self.dut
        self.pins[cycle] = (dut.phy_data.value.to_unsigned(), dut.phy_valid.value.to_unsigned(),
                            int(dut.bcr.value), int(dut.rst_n.value))

    def bank(self, mode: Mode) -> BankConfig:
        return BankConfig(chip_mode=int(mode), lane_enable=(1 << TOWER_LANES) - 1)

    async def load_bank(self, mode: Mode) -> BankConfig:
        regs = self.env.regs
        await self.env.write(regs.BANK_SHADOW_BASE + regs.BK_MODE, int(mode))
        await self.env.write(regs.BANK_SHADOW_BASE + regs.BK_LANE_ENABLE, (1 << TOWER_LANES) - 1)
        return self.bank(mode)

    async def arm(self, commit_bx: int, bank: BankConfig):
        regs = self.env.regs
        await self.env.write(regs.REG_COMMIT_BX, commit_bx)
        await self.env.write(regs.REG_CONTROL, ARM)
        self.commits.append((self.env.cycle, commit_bx, bank))

    async def start(self, offset: int = 100):
        """Setup, first BCR, senders and a commit that enables the tower lanes."""
        env = self.env
        await env.start()
        env.add_sampler(self._sample)
        await env.reset()
        regs = env.regs
        self.access = Pins(keep=False).attach(env)

        if self.orbit != env.timeline.orbit:
            await env.set_orbit(length=self.orbit)
        await env.set_delay(self.delay)
        env.serializer.setup_mode(self.mode, LATENCY)
        for lane in range(TOWER_LANES, frames.NUM_LANES):
            env.serializer.setup(lane, active=False)
        env.serializer.set_source(self.source)
        for lane in range(TOWER_LANES):
            await env.set_lane_latency(lane, LATENCY)
        await env.write(regs.REG_MON_THRESHOLD, self.threshold)
        bank = await self.load_bank(self.mode)

        await self.set_offset(offset)
        self.bcr_cycles.append(await env.bcr())
        crossing, _ = env.timeline.locate(env.cycle)
        env.serializer.start(crossing + 1)
        await self.arm(env.timeline.bx(crossing + 3), bank)
        await env.cycles(SETTLE)

    async def set_offset(self, offset: int):
        env = self.env
        await env.set_orbit(offset=offset)

        # one wait state, so the write takes effect in the ready cycle
        cycle = self.access.last_write(env.regs.REG_BCR_OFFSET) + 1
        self.setup_writes.append((cycle, dict(bcr_offset=offset)))

    async def set_phase(self, phase: int) -> int:
        """DELAY write with a new RELEASE_PHASE. Returns the cycle in which it takes effect."""
        env = self.env
        delay = Delay(phase=phase, **ALIGN_DELAY)
        await env.set_delay(delay)
        cycle = self.access.last_write(env.regs.REG_DELAY) + 1
        self.setup_writes.append((cycle, dict(delay=(delay.h_left, delay.h_down, delay.align,
                                                     delay.phase))))
        self.delay = delay
        return cycle

    async def pulse(self, cycle: int):
        if self.env.cycle < cycle - 1:
            await at_cycle(self.env, cycle - 1)
        driven = await self.env.bcr()
        assert driven == cycle, f"BCR in cycle {driven}, due {cycle}"
        self.dut._log.info(f"BCR in cycle {driven}, timer phase {self.phase_of(driven)}")
        self.bcr_cycles.append(driven)

    def phase_of(self, cycle: int) -> int:
        return self.env.timeline.locate(cycle)[1]

    def cycle_at_phase(self, phase: int, lead: int) -> int:
        return self.env.next_cycle(lambda cycle: self.phase_of(cycle) == phase, lead)

    async def strobe(self, bits: int, target: Optional[int] = None) -> int:
        """MON_CTRL write completing in ``target`` when given, and the counts after a snapshot."""
        env, regs = self.env, self.env.regs
        if target is not None:
            lag = self.write_lag.get(regs.REG_MON_CTRL, 2)
            assert env.cycle < target - lag, f"MON_CTRL write for cycle {target} is late"
            await env.until(target - lag)
        issued = env.cycle
        await env.write(regs.REG_MON_CTRL, bits)
        cycle = self.access.last_write(regs.REG_MON_CTRL)
        self.write_lag[regs.REG_MON_CTRL] = cycle - issued
        assert target is None or cycle == target, f"MON_CTRL took effect in {cycle}, not {target}"
        self.mon_writes.append((bits, cycle))
        if bits & SNAPSHOT:
            self.seen.append(await access.read_counts(env))
        return cycle

    async def wait_free(self):
        regs = self.env.regs
        free = 1 << regs.STATUS_SHADOW_FREE_SHIFT
        armed = 1 << regs.STATUS_ARMED_SHIFT
        for _ in range(STATUS_POLLS):
            if await self.env.read(regs.REG_STATUS) & (free | armed) == free:
                return
            await self.env.cycles(PHASES)
        raise AssertionError("the shadow bank never became free")

    # ------------------------------------------------------------------------
    # Model
    # ------------------------------------------------------------------------
    def hits(self, release) -> List[int]:
        if release.bank.chip_mode == Mode.SELECTOR:
            return [0] * frames.NUM_BLOCKS
        return spy.block_hits(cluster.tower_image(release.lanes), self.threshold)

    def run_model(self):
        """Counted crossings and their hits, then MON_COUNT0-7 of every snapshot."""
        low = [cycle for cycle, record in self.pins.items() if not record[3]]
        self.origin = origin = max(low) + 1 + RESET_SYNC
        words, valid, bcr = model_inputs(self.pins, origin, max(self.pins))
        setup = SetupConfig(orbit_len=self.orbit, h_left=self.first_delay.h_left,
                            h_down=self.first_delay.h_down, align=self.first_delay.align,
                            release_phase=self.first_delay.phase)
        setup.lane_latency = [LATENCY] * TOWER_LANES + [0] * (frames.NUM_LANES - TOWER_LANES)
        writes = [SetupWrite(cycle=cycle - origin, **fields) for cycle, fields in self.setup_writes]
        banks = {0: BankConfig()}
        commits = []
        for count, (cycle, commit_bx, bank) in enumerate(self.commits, start=1):
            banks[count] = bank
            commits.append(Commit(arm_cycle=cycle - origin, commit_bx=commit_bx))
        self.result = ChipModel(setup, banks, commits).run(words, valid, bcr, setup_writes=writes)

        releases = {rel.check_cycle: rel for rel in self.result.releases["main"]}
        checks = spy.counted_checks(sorted(releases), self.result.timeline.jumps)
        self.adds = [(check + origin + spy.MON_ADD_AFTER_CHECK, self.hits(releases[check]))
                     for check in checks]
        self.cut = sorted(set(releases) - set(checks))
        self.cut_with_towers = [check for check in self.cut if check + origin > self.bcr_cycles[0]
                                and any(self.hits(releases[check]))]
        return spy.monitor_snapshots(self.adds, self.mon_writes)

    # ------------------------------------------------------------------------
    # Checks
    # ------------------------------------------------------------------------
    def errors(self, whole: bool) -> List[str]:
        wanted = self.run_model()
        assert len(wanted) == len(self.seen)
        writes = [cycle for bits, cycle in self.mon_writes if bits & SNAPSHOT]
        clears = [cycle for bits, cycle in self.mon_writes if bits & CLEAR]
        errors = []
        for index, (counts, expected) in enumerate(zip(self.seen, wanted)):
            if expected is None:
                continue
            bad_sum = whole and any(count % PER_CROSSING for count in counts)
            if counts == expected and not bad_sum:
                continue
            end = writes[index]
            begin = max((cycle for cycle in clears if cycle < end), default=None)
            errors.append(self.describe(begin, end, counts, expected, bad_sum))
        return errors

    def describe(self, begin: int, end: int, counts, expected, bad_sum: bool) -> str:
        origin = self.origin
        pulses = [cycle - begin for cycle in self.bcr_cycles if begin - 30 <= cycle <= end]
        phases = [self.result.timeline.phase[cycle - origin] for cycle in self.bcr_cycles
                  if begin - 30 <= cycle <= end]
        cut = [cycle + origin - begin for cycle in self.cut if begin - 40 <= cycle + origin <= end]
        adds = [(cycle - begin, hits[0]) for cycle, hits in self.adds
                if begin - 5 <= cycle <= end + 5]
        note = ", no sum of whole crossings" if bad_sum else ""
        return (f"window from w {begin} to w {end}: {[hex(count) for count in counts]}, model "
                f"{[hex(count) for count in expected]}{note}. Relative to the clear: BCRs "
                f"{pulses} in timer phases {phases}, cut checks {cut}, model adds (cycle, block 0) "
                f"{adds}")


def log_counts(run: MoveRun):
    for counts in run.seen:
        run.dut._log.info(f"counts {[hex(count) for count in counts]}")


# ----------------------------------------------------------------------------
# Strobes beside a restart, with data
# ----------------------------------------------------------------------------
STROBE_AFTER   = (6, 9, 12, 14, 15, 16, 18, 21, 24, 4)
ROUND_CYCLES   = 170
DATA_THRESHOLD = 1


async def strobes_beside_restarts(dut, release_phase: int):
    """A moving BCR in every timer phase, each followed by SNAPSHOT with CLEAR near its adds."""
    name = f"strobes_at_release_phase_{release_phase}"
    run = MoveRun(dut, seed_of("test_monitor_moves", name), release_phase, DATA_THRESHOLD)
    await run.start()
    await run.strobe(SNAPSHOT | CLEAR)

    for index in range(3 * PHASES):
        phase = index % PHASES
        after = STROBE_AFTER[(index + index // PHASES * 3) % len(STROBE_AFTER)]
        pulse = run.cycle_at_phase(phase, ROUND_CYCLES - after)
        cocotb.start_soon(run.pulse(pulse))
        await run.strobe(SNAPSHOT | CLEAR, pulse + after)
    await run.env.cycles(SETTLE)

    log_counts(run)
    errors = run.errors(whole=False)
    assert not errors, "\n".join(errors)

    # a cut crossing with towers shows in the counts if it is added
    counted = [hits for _, hits in run.adds if any(hits)]
    cut = len(run.cut_with_towers)
    assert cut >= PHASES, f"{cut} cut crossings with towers"
    assert len(counted) >= 3 * PHASES, f"only {len(counted)} crossings with towers counted"


@cocotb.test()
async def strobes_at_release_phase_8(dut):
    """RELEASE_PHASE 8, where every restart enters a schedule crossing at offset 2."""
    await strobes_beside_restarts(dut, 8)


@cocotb.test()
async def strobes_at_release_phase_5(dut):
    """RELEASE_PHASE 5, where every restart enters a schedule crossing at offset 5."""
    await strobes_beside_restarts(dut, 5)


# ----------------------------------------------------------------------------
# Two BCRs close together, HCAL mode, across the orbit wrap
# ----------------------------------------------------------------------------
PAIR_GAPS     = range(2, PHASES + 1)
PAIR_PHASES   = (5, 0)
PAIR_ORBIT    = 64
PAIR_OFFSET   = PAIR_ORBIT - 1
PAIR_STROBE   = 30
PAIR_CYCLES   = 90


@cocotb.test()
async def restart_pairs(dut):
    """Two moving BCRs 2 to 10 cycles apart, HCAL mode, BX IDs wrapping after every restart."""
    run = MoveRun(dut, seed_of("test_monitor_moves", "restart_pairs"), 8, 0, mode=Mode.HCAL,
                  orbit=PAIR_ORBIT)
    await run.start(offset=PAIR_OFFSET)
    await run.strobe(SNAPSHOT | CLEAR)

    async def pair(first: int, gap: int):
        await run.pulse(first)
        await run.pulse(first + gap)

    for phase in PAIR_PHASES:
        for gap in PAIR_GAPS:
            first = run.cycle_at_phase(phase, PAIR_CYCLES - PAIR_STROBE)
            cocotb.start_soon(pair(first, gap))
            await run.strobe(SNAPSHOT | CLEAR, first + PAIR_STROBE)
    await run.env.cycles(SETTLE)

    log_counts(run)
    errors = run.errors(whole=True)
    moves = run.result.timeline.jumps
    assert len(moves) == 1 + 2 * len(PAIR_PHASES) * len(PAIR_GAPS), f"{len(moves)} moves"
    assert not errors, "\n".join(errors)


@cocotb.test()
async def consecutive_pulses(dut):
    """BCR high in two consecutive cycles, in every timer phase, each pulse a BCR of its own."""
    # phase 5 goes last because the halo checker stops the simulation there
    phases = [phase for phase in range(PHASES) if phase != 5] + [5]
    run = MoveRun(dut, seed_of("test_monitor_moves", "consecutive_pulses"), 8, 0)
    await run.start()
    await run.strobe(SNAPSHOT | CLEAR)

    async def pair(first: int):
        await run.pulse(first)
        await run.pulse(first + 1)

    for phase in phases:
        first = run.cycle_at_phase(phase, PAIR_CYCLES - PAIR_STROBE)
        cocotb.start_soon(pair(first))
        await run.strobe(SNAPSHOT | CLEAR, first + PAIR_STROBE)
    await run.env.cycles(SETTLE)

    log_counts(run)
    errors = run.errors(whole=True)
    assert len(run.result.timeline.jumps) == 1 + 2 * len(phases)
    assert not errors, "\n".join(errors)


# ----------------------------------------------------------------------------
# Release-phase waits, alone and with a BCR inside
# ----------------------------------------------------------------------------
WAIT_ROUNDS = [
    (3, "bcr", 0), (9, "bcr", 2), (2, "bcr", 2), (8, "bcr", 1), (4, "bcr", 5),
    (1, "strobe", -1), (6, "strobe", 0), (0, "strobe", 1), (7, "bcr", 6), (8, "strobe", 0),
]
WAIT_STROBE  = 14
WAIT_CYCLES  = 120


def wait_end(run: MoveRun, write: int, old: int) -> int:
    """Last offset-9 cycle before the wait that a RELEASE_PHASE write in ``write`` starts."""
    offset = (run.phase_of(write) - old) % PHASES
    end = write + PHASES - 1 - offset
    return end + PHASES if offset >= PHASES - 2 else end


@cocotb.test()
async def restart_in_phase_wait(dut):
    """RELEASE_PHASE changes, with a moving BCR in the wait or a strobe on the add after it.

    In a BCR round the restart falls ``step`` cycles into the wait of (new - old) mod 10
    cycles. In a strobe round SNAPSHOT with CLEAR acts ``step`` cycles after the add cycle
    of the crossing checked last before the wait.
    """
    run = MoveRun(dut, seed_of("test_monitor_moves", "restart_in_phase_wait"), 8, 0)
    await run.start()
    await run.wait_free()
    await run.strobe(SNAPSHOT | CLEAR)

    for phase, kind, step in WAIT_ROUNDS:
        old = run.delay.phase
        start = run.cycle_at_phase((old + 1) % PHASES, WRITE_LEAD)
        await run.env.until(start)
        write = await run.set_phase(phase)
        end = wait_end(run, write, old)
        length = (phase - old) % PHASES
        assert end - write <= PHASES, f"RELEASE_PHASE write in {write} waits too long"
        if kind == "bcr":
            assert step < length, f"step {step} is outside a wait of {length}"
            pulse = end + 1 + step - BCR_EFFECT
            cocotb.start_soon(run.pulse(pulse))
            target = pulse + WAIT_STROBE
        else:
            target = end - (PHASES - 1) + spy.MON_ADD_AFTER_CHECK - spy.MON_CTRL_ACTS_AFTER + step
        await run.strobe(SNAPSHOT | CLEAR, target)
        await run.env.until(write + WAIT_CYCLES)
    await run.env.cycles(SETTLE)

    log_counts(run)
    errors = run.errors(whole=True)
    timeline = run.result.timeline
    waits = sum(1 for cycle in range(1, timeline.cycles)
                if timeline.offset[cycle] is None and timeline.offset[cycle - 1] is not None)
    # a restart in the first cycle of a wait leaves no cycle of it
    opened = sum(1 for _, kind, step in WAIT_ROUNDS if kind == "strobe" or step > 0)
    assert waits == opened, f"{waits} release-phase waits, not {opened}"
    assert not errors, "\n".join(errors)


# ----------------------------------------------------------------------------
# Commits between ECAL and selector mode across a restart
# ----------------------------------------------------------------------------
COMMIT_LEAD    = 12
RESTART_SHIFTS = (-14, -9, -4, -1, 0, 1, 2, 6, 11, 17)
COMMIT_STROBES = (-30, 15, 60)


@cocotb.test()
async def commits_across_restart(dut):
    """ECAL and selector epochs alternate, each commit firing beside a BCR that keeps the BX IDs.

    The restart moves the phase only, so the commit fires on schedule and every crossing keeps
    the epoch recorded at the left halo point. Selector crossings add nothing.
    """
    run = MoveRun(dut, seed_of("test_monitor_moves", "commits_across_restart"), 6, 0)
    await run.start()
    env = run.env
    mode = Mode.ECAL
    await run.strobe(SNAPSHOT | CLEAR)

    for shift in RESTART_SHIFTS:
        await run.wait_free()
        mode = Mode.SELECTOR if mode == Mode.ECAL else Mode.ECAL
        bank = await run.load_bank(mode)
        now, _ = env.timeline.locate(env.cycle)
        commit = now + COMMIT_LEAD
        await run.arm(env.timeline.bx(commit), bank)

        # the commit fires at offset 0 where the left point reads the commit BX
        fire = env.timeline.start(commit + run.delay.h_left) + run.delay.phase
        effect = fire + shift
        if run.phase_of(effect - 1) == PHASES - 1:
            effect += 1
        pulse = effect - BCR_EFFECT

        # a restart before the offset 0 of its crossing enters that BX ID again, so no
        # schedule crossing is stepped past and the commit BX still reaches the left point
        crossing, phase = env.timeline.locate(effect - 1)
        if phase >= run.delay.phase:
            crossing += 1
        await run.set_offset(env.timeline.bx(crossing) % run.orbit)
        strobes = [pulse + lead for lead in COMMIT_STROBES]
        cocotb.start_soon(run.pulse(pulse))
        for target in strobes:
            await run.strobe(SNAPSHOT | CLEAR, target)
    await env.cycles(SETTLE)

    log_counts(run)
    errors = run.errors(whole=True)
    fired = run.result.commit_cycles
    assert len(fired) == 1 + len(RESTART_SHIFTS), f"{len(fired)} commits fired"
    assert len(run.result.timeline.jumps) == 1 + len(RESTART_SHIFTS)
    assert any(not any(hits) for _, hits in run.adds), "no selector crossing was released"
    assert not errors, "\n".join(errors)


# ----------------------------------------------------------------------------
# Reset while a cut crossing is in flight
# ----------------------------------------------------------------------------
RESET_AFTER    = (8, 12, 15, 17, 19, 21)
RESET_LEAD     = 40
RESET_SNAPSHOT = 70


@cocotb.test()
async def reset_after_restart(dut):
    """rst_n asserted 8 to 21 cycles after a BCR in phase 5 at RELEASE_PHASE 8.

    After the reset the counts read zero and then add one crossing per main release check
    of the timer running from reset, at the reset value of DELAY.
    """
    run = MoveRun(dut, seed_of("test_monitor_moves", "reset_after_restart"), 8, 0)
    await run.start()
    await run.wait_free()
    env = run.env
    errors = []

    for after in RESET_AFTER:
        origin = max(cycle for cycle, record in run.pins.items() if not record[3]) + 1 + RESET_SYNC
        await env.set_delay(run.first_delay)
        pulse = env.next_cycle(lambda cycle: (cycle - origin) % PHASES == 5, RESET_LEAD)
        await run.pulse(pulse)
        await env.until(pulse + after)
        await env.reset()

        origin = max(cycle for cycle, record in run.pins.items() if not record[3]) + 1 + RESET_SYNC
        first = await access.read_counts(env)
        await env.until(origin + RESET_SNAPSHOT)
        snapshot = await run.strobe(SNAPSHOT)
        seen = run.seen[-1]

        # the timer runs from reset at phase 0, so the main point checks at offset 0 of DELAY's
        # reset value
        timeline = Timeline(SetupConfig(), snapshot + PHASES - origin)
        adds = [(cycle + origin + spy.MON_ADD_AFTER_CHECK, [PER_CROSSING] * frames.NUM_BLOCKS)
                for cycle in range(timeline.cycles) if timeline.offset[cycle] == 0]
        expected = spy.monitor_snapshots(adds, [(CLEAR, origin - 1), (SNAPSHOT, snapshot)])[0]
        dut._log.info(f"reset {after} cycles after the BCR: {[hex(count) for count in seen]}")
        if first != [0] * frames.NUM_BLOCKS:
            errors.append(f"reset {after} cycles after the BCR: first read {first}")
        if seen != expected:
            errors.append(f"reset {after} cycles after the BCR: {[hex(count) for count in seen]}, "
                          f"model {[hex(count) for count in expected]}")
    assert not errors, "\n".join(errors)


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [
    "strobes_at_release_phase_8",
    "strobes_at_release_phase_5",
    "restart_pairs",
    "consecutive_pulses",
    "restart_in_phase_wait",
    "commits_across_restart",
    "reset_after_restart",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_monitor_moves(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

# ============================================================================
# test_bcr_sync.py : BCR restart cycle and crossings read before sync
# ============================================================================
import random
from typing import Dict, List, Tuple

import cocotb
import pytest

import sim
from model import frames
from model.chip import RESTART_FIRST, RESTART_HALO_LAST, RESTART_MAIN_LAST, ChipModel, Commit
from model.config import BankConfig
from model.frames import FrameType, Mode, OutLane
from model.lanepath import (BCR_EFFECT, FT_IDLE, PHASES, SetupWrite, build_frame,
                            consumed_lanes, status_value)
from tb.cases import seed_of
from tb.env import BCR_PHASE, Delay, model_inputs
from test_failover import failover_plan
from test_hcal_lut_bcr import PhaseMoveRun, shadow_free
from test_lane_path import (MAIN_TO_HEADER, RESET_SYNC, LanePath, Plan, at_cycle, delays_for,
                            restart_flags, restart_skip)
from test_registers import Apb

HALO_TO_HEADER = 14
HALO_LANES     = (int(OutLane.HALO_DOWN), int(OutLane.HALO_LEFT))
WRITE_OFFSET   = 4
NEW_ORBIT      = 1500
RESTART_PHASE  = 4


# ----------------------------------------------------------------------------
# Timer probes
# ----------------------------------------------------------------------------
def place_probe(run: LanePath, lane: int, cycle: int):
    """Two frames on a physical lane, the second header at the pins in ``cycle``.

    The lane confirms on the pair, so LANE_STATUS keeps the phase and BX ID
    of the timer in ``cycle``. The frames carry BX ID 0, so the distance in
    LANE_STATUS is the local BX ID itself. The lane loses lock later, which
    is counted.
    """
    assert run.env.cycle < cycle - PHASES - 1, f"probe for cycle {cycle} placed too late"
    words = build_frame(0, lane, FT_IDLE, [0] * frames.PAYLOAD_WORDS)
    run.env.serializer.place(lane, cycle - PHASES, words)
    run.env.serializer.place(lane, cycle, words)


def probed(run: LanePath, lane: int) -> Tuple[int, int]:
    """(phase, BX ID) of the last header of a probe lane, from LANE_STATUS."""
    field = run.counters[lane][3] >> 16
    return field & 0xF, field >> 4


def timer_at(run: LanePath, cycle: int) -> Tuple[int, int]:
    """(phase, BX ID) of ``cycle`` on the testbench timeline."""
    crossing, phase = run.env.timeline.locate(cycle)
    return phase, run.env.timeline.bx(crossing)


def check_probes(run: LanePath, probes: Dict[int, int], fixed: Dict[int, Tuple[int, int]],
                 label: str) -> List[str]:
    """Probe lanes against the testbench timeline, the model and fixed values.

    ``probes`` maps a lane to its cycle and ``fixed`` maps a cycle to the
    (phase, BX ID) worked out for it by hand.
    """
    errors = []
    last = len(run.result.timeline.phase) - 1
    for lane, cycle in probes.items():
        seen = probed(run, lane)
        field = status_value(run.result.traces[lane], last)
        model = (field & 0xF, field >> 4) if field is not None else None
        wanted = {"timeline": timer_at(run, cycle), "model": model}
        if cycle in fixed:
            wanted["specification"] = fixed[cycle]
        for source, want in wanted.items():
            if seen != want:
                errors.append(f"{label}: timer in cycle {cycle} read (phase, BX) {seen} on "
                              f"lane {lane}, {source} {want}")
    return errors


# ----------------------------------------------------------------------------
# Frames at the pins
# ----------------------------------------------------------------------------
def whole_frames(run: LanePath, first: int, last: Dict[int, int]):
    """(output lane, header cycle, parsed frame) of every whole non-idle frame.

    Headers run from model cycle ``first`` to ``last[lane]``.
    """
    found = []
    for lane in range(frames.NUM_OUT_LANES):
        for header in range(first, last[lane] + 1):
            words, present = run.out_words(lane, header)
            if not all(present) or not frames.is_marker(words[0]):
                continue
            parsed = frames.parse_frame(words)
            if parsed.ok and parsed.frame.ftype != FrameType.IDLE:
                found.append((lane, header, parsed.frame))
    return found


def window_ends(pulse: int) -> Dict[int, int]:
    """Last header cycle of the restart windows of a BCR in ``pulse``."""
    return {lane: pulse + (RESTART_HALO_LAST if lane in HALO_LANES else RESTART_MAIN_LAST)
            for lane in range(frames.NUM_OUT_LANES)}


def unflagged(run: LanePath, first: int, pulse: int) -> Tuple[int, List[str]]:
    """Whole frames up to the restart windows of ``pulse`` that leave without the flag."""
    found = whole_frames(run, first, window_ends(pulse))
    errors = [f"output lane {lane}: BX {frame.bx} with header in cycle "
              f"{run.env_cycle(header)}, {header - pulse} cycles after the first BCR, "
              f"is not degraded" for lane, header, frame in found if not frame.degraded]
    return len(found), errors


def first_after(run: LanePath, lane: int, header: int, bx: int, degraded: int = 0) -> List[str]:
    """The whole frame due in ``header`` carries ``bx`` and the given degraded bit."""
    words, present = run.out_words(lane, header)
    parsed = frames.parse_frame(words)
    seen = (all(present), parsed.ok, parsed.frame.bx, parsed.frame.degraded)
    if seen != (True, True, bx, degraded):
        return [f"output lane {lane}, header cycle {run.env_cycle(header)}: (whole, CRC, BX, "
                f"degraded) {seen}, expected (True, True, {bx}, {degraded})"]
    return []


# ----------------------------------------------------------------------------
# Runs
# ----------------------------------------------------------------------------
class SyncRun(LanePath):
    """One chip with its reset bank, so no lane is live and only the timer flags."""

    def __init__(self, dut, plan: Plan, env=None):
        super().__init__(dut, plan, env)
        self.apb = None
        self.offset_writes: List[Tuple[int, int]] = []

    async def configure(self):
        env, plan = self.env, self.plan
        await env.set_orbit(plan.orbit, plan.bcr_offset)
        await env.set_delay(plan.delay)
        self.apb = Apb(env)

        # the bench timeline follows the timer from reset
        self.origin = self.last_reset() + 1 + RESET_SYNC
        env.timeline.segments = [(0, self.origin, 0)]

    def cycle_in_phase(self, phase: int, lead: int) -> int:
        timeline = self.env.timeline
        return self.env.next_cycle(lambda cycle: timeline.locate(cycle)[1] == phase, lead)

    def run_model(self):
        self.origin = self.find_origin()
        words, valid, bcr = model_inputs(self.pins, self.origin, max(self.pins))
        writes = [SetupWrite(cycle=self.model_cycle(cycle), bcr_offset=value)
                  for cycle, value in self.offset_writes]
        model = ChipModel(self.setup_config(), {0: BankConfig()})
        self.result = model.run(words, valid, bcr, setup_writes=writes)
        return self.result

    def skip_restarts(self):
        timeline = self.result.timeline
        for pulse in timeline.jumps:
            self.skip_windows.append(restart_skip(timeline, pulse))


class WriteRun(PhaseMoveRun):
    """ECAL traffic from reset, with DELAY and ORBIT_LEN writes before the first BCR."""

    def __init__(self, dut, plan):
        super().__init__(dut, plan)
        self.apb = None
        self.writes: List[SetupWrite] = []

    def run_model(self):
        self.origin = self.find_origin()
        words, valid, bcr = model_inputs(self.pins, self.origin, max(self.pins))
        commits = [Commit(arm_cycle=self.model_cycle(self.arm_cycle), commit_bx=self.commit_bx)]
        writes = [SetupWrite(cycle=self.model_cycle(cycle), bcr_offset=value)
                  for cycle, value in self.offset_writes]
        writes += [SetupWrite(cycle=self.model_cycle(write.cycle), orbit_len=write.orbit_len,
                              delay=write.delay) for write in self.writes]
        model = ChipModel(self.setup_config(), {0: BankConfig(), 1: self.bank()}, commits)
        self.result = model.run(words, valid, bcr, setup_writes=writes)
        return self.result

    async def setup_write(self, address: int, value: int, write: SetupWrite) -> int:
        """One write completing at schedule offset WRITE_OFFSET. Returns its cycle."""
        env = self.env
        cycle = env.next_cycle(lambda cycle: env.schedule_offset(cycle) == WRITE_OFFSET, 4)
        access = await self.apb.transfer(True, address, value, setup=cycle - 2)
        assert not access.error and access.last == cycle, \
            f"write 0x{value:08x} to 0x{address:03x}: PSLVERR {int(access.error)}, " \
            f"completed in cycle {access.last}, due {cycle}"
        write.cycle = access.last
        self.writes.append(write)
        return access.last

    async def write_delay(self, delay: Delay) -> int:
        cycle = await self.setup_write(
            self.regs.REG_DELAY, delay.pack(),
            SetupWrite(0, delay=(delay.h_left, delay.h_down, delay.align, delay.phase)))
        self.env.delay = delay
        return cycle


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def first_bcr_cycle(dut):
    """The first BCR in cycle t: t + 1 and t + 2 undisturbed, phase 0 and BCR_OFFSET in t + 3.

    BX_SYNCED is read in t + 2 and in t + 3. No lane is enabled, so a frame
    can only be degraded by the timer, and every one sent before the first
    BCR must be.
    """
    seed = seed_of("test_bcr_sync", "first_bcr_cycle")
    rng = random.Random(seed)
    previous = None
    errors = []
    for phase, lag in ((4, 2), (8, 3)):
        delay = Delay(h_left=1, h_down=2, align=rng.randrange(3, 12), phase=rng.randrange(PHASES))
        plan = Plan(seed=seed + phase, orbit=3564, bcr_offset=rng.randrange(100, 3000),
                    delay=delay)
        run = SyncRun(dut, plan, previous.env if previous else None)
        await run.start_after(previous)
        previous = run
        env, regs = run.env, run.regs
        label = f"BCR in phase {phase}"
        origin = run.origin

        status = await run.apb.transfer(False, regs.REG_STATUS)
        if status.data & regs.STATUS_BX_SYNCED_MASK:
            errors.append(f"{label}: BX_SYNCED set before the first BCR")

        # probes from the pulse to the second crossing after the restart
        pulse = run.cycle_in_phase(phase, 3 * PHASES)
        probes = {lane: pulse + step for lane, step in enumerate((0, 1, 2, 3, 4, 12, 13))}
        for lane, cycle in probes.items():
            place_probe(run, lane, cycle)

        read = cocotb.start_soon(run.apb.transfer(False, regs.REG_STATUS, setup=pulse + lag - 1))
        await run.bcr(pulse)
        status = await read
        synced = bool(status.data & regs.STATUS_BX_SYNCED_MASK)
        if status.first != pulse + lag or synced != (lag >= BCR_EFFECT):
            errors.append(f"{label}: STATUS read in cycle t + {status.first - pulse} shows "
                          f"BX_SYNCED {int(synced)}")
        await env.until(pulse + PHASES * (delay.align + 8))
        await run.finish()
        run.run_model()
        run.skip_restarts()

        # the pre-pulse count runs on through t + 2 and the restart lands in t + 3
        def from_reset(cycle: int) -> Tuple[int, int]:
            return (cycle - origin) % PHASES, (cycle - origin) // PHASES % plan.orbit

        offset = plan.bcr_offset
        fixed = {pulse + 1: from_reset(pulse + 1), pulse + 2: from_reset(pulse + 2),
                 pulse + 3: (0, offset), pulse + 4: (1, offset), pulse + 12: (9, offset),
                 pulse + 13: (0, offset + 1)}
        errors += check_probes(run, probes, fixed, label)

        # first frames of the new timeline, inside the window of the moving first BCR
        effect = run.model_cycle(pulse) + BCR_EFFECT
        errors += first_after(run, int(OutLane.MAXIMA), effect + delay.phase + MAIN_TO_HEADER,
                              (offset - delay.align) % plan.orbit, degraded=1)
        errors += first_after(run, int(OutLane.HALO_LEFT),
                              effect + delay.phase + HALO_TO_HEADER,
                              (offset - delay.h_left) % plan.orbit, degraded=1)

        # nothing unflagged before the first BCR, and the model after it
        count, problems = unflagged(run, 0, run.model_cycle(pulse))
        errors += [f"{label}: {text}" for text in problems[:8]]
        if count < 4 * 4:
            errors.append(f"{label}: {count} whole frames before the first BCR")
        errors += [f"{label}: {text}"
                   for text in run.compare() + run.check_counters() + run.apb.problems]
        dut._log.info(f"{label}: {count} frames before sync, compared {run.compared}")
    assert not errors, "\n".join(errors)


@cocotb.test()
async def bcr_after_sync(dut):
    """A natural BCR in phase 7, a BCR in phase 9 and two BCRs in consecutive cycles.

    BCR_OFFSET changes in the cycle of the second of the two pulses, so each
    loads its own, and then in the cycle of a last pulse, which loads it.
    """
    seed = seed_of("test_bcr_sync", "bcr_after_sync")
    rng = random.Random(seed)
    orbit, offset = 64, rng.randrange(32, 64)
    delay = Delay(h_left=1, h_down=2, align=rng.randrange(3, 12), phase=rng.randrange(PHASES))
    run = SyncRun(dut, Plan(seed=seed, orbit=orbit, bcr_offset=offset, delay=delay))
    await run.start()
    env, regs = run.env, run.regs
    errors = []
    probes: Dict[int, int] = {}
    fixed: Dict[int, Tuple[int, int]] = {}

    def natural_start(lead: int) -> int:
        """Phase 0 of the next crossing with BX ID BCR_OFFSET, ``lead`` cycles away or more."""
        crossing = env.timeline.locate(env.cycle + lead)[0] + 1
        while env.timeline.bx(crossing) != offset:
            crossing += 1
        return env.timeline.start(crossing)

    def probe_steps(lane: int, pulse: int, steps) -> int:
        for step in steps:
            probes[lane] = pulse + step
            place_probe(run, lane, pulse + step)
            lane += 1
        return lane

    # synchronizing BCR in phase 7, which moves the BX ID only
    pulse = run.cycle_in_phase(BCR_PHASE, 3 * PHASES)
    lane = probe_steps(0, pulse, (1, 2, 3, 4))
    fixed[pulse + 3] = (0, offset)
    await run.bcr(pulse)

    # natural BCR in phase 7
    natural = natural_start(3 * PHASES) - BCR_EFFECT
    lane = probe_steps(lane, natural, (1, 2, 3, 4))
    fixed.update({natural + 2: (9, (offset - 1) % orbit), natural + 3: (0, offset),
                  natural + 4: (1, offset)})
    await run.bcr(natural)
    await env.cycles(4 * PHASES)
    count = await run.apb.transfer(False, regs.REG_BCR_ERRORS)
    irq = await run.apb.transfer(False, regs.REG_IRQ_STATUS)
    if count.data or irq.data & 1 << regs.IRQ_STATUS_BCR_ERROR_SHIFT:
        errors.append(f"natural BCR: BCR_ERRORS {count.data}, IRQ_STATUS 0x{irq.data:x}")

    # BCR in phase 9 before BX ID BCR_OFFSET, natural before the registered pin
    late = natural_start(3 * PHASES) - 1
    lane = probe_steps(lane, late, (1, 2, 3, 4))
    fixed.update({late + 1: (0, offset), late + 2: (1, offset), late + 3: (0, offset),
                  late + 4: (1, offset)})
    await run.bcr(late)
    await env.cycles(40 * PHASES)

    # two pulses in consecutive cycles, BCR_OFFSET written in the cycle of the second
    first = run.cycle_in_phase(5, 3 * PHASES)
    new_offset = (offset + 17) % orbit
    lane = probe_steps(lane, first, (2, 3, 4, 5))
    fixed.update({first + 3: (0, offset), first + 4: (0, new_offset),
                  first + 5: (1, new_offset)})
    write = cocotb.start_soon(run.apb.transfer(True, regs.REG_BCR_OFFSET, new_offset,
                                               setup=first - 1))
    await run.bcr(first)
    env.timeline.offset = new_offset
    second = await env.bcr()
    run.bcr_cycles.append(second)
    access = await write
    if second != first + 1 or access.last != first + 1 or access.error:
        errors.append(f"second pulse in cycle {second}, BCR_OFFSET write completed in cycle "
                      f"{access.last} with PSLVERR {int(access.error)}, both due in {first + 1}")
    run.offset_writes.append((access.last, new_offset))
    await env.cycles(40 * PHASES)

    # a BCR_OFFSET write completing in the cycle of the pulse is loaded by it
    edge = run.cycle_in_phase(2, 3 * PHASES)
    last_offset = (new_offset + 9) % orbit
    lane = probe_steps(lane, edge, (2, 3))
    fixed[edge + 3] = (0, last_offset)
    write = cocotb.start_soon(run.apb.transfer(True, regs.REG_BCR_OFFSET, last_offset,
                                               setup=edge - 2))
    env.timeline.offset = last_offset
    await run.bcr(edge)
    access = await write
    if access.last != edge or access.error:
        errors.append(f"BCR_OFFSET write completed in cycle {access.last} with PSLVERR "
                      f"{int(access.error)}, due with the pulse in {edge}")
    run.offset_writes.append((access.last, last_offset))
    await env.cycles(40 * PHASES)
    await run.finish()

    run.run_model()
    run.skip_restarts()
    timeline = run.result.timeline
    moved = [run.model_cycle(cycle) for cycle in (pulse, late, first, second, edge)]
    if timeline.jumps != moved or timeline.bcr_errors != moved[1:]:
        errors.append(f"model restarts {timeline.jumps} and BCR errors {timeline.bcr_errors}, "
                      f"pulses that move the timeline {moved}")
    errors += check_probes(run, probes, fixed, "after sync")

    # the natural BCR flags nothing, the others flag their windows
    model_natural = run.model_cycle(natural)
    ends = window_ends(model_natural)
    quiet = whole_frames(run, model_natural + RESTART_FIRST, ends)
    errors += [f"natural BCR: output lane {lane} BX {frame.bx} degraded, header "
               f"{header - model_natural} cycles after the pulse"
               for lane, header, frame in quiet if frame.degraded]
    if len(quiet) < 4:
        errors.append(f"natural BCR: {len(quiet)} whole frames in its window")
    errors += restart_flags(run, moved[1:])
    errors += run.compare() + run.check_counters() + run.apb.problems
    dut._log.info(f"compared {run.compared}, {len(quiet)} frames after the natural BCR")
    assert not errors, "\n".join(errors)


@cocotb.test()
async def setup_writes_before_sync(dut):
    """DELAY and ORBIT_LEN writes before the first BCR under traffic flag every crossing.

    Shortening ALIGN skips two crossings and lengthening it reads two again.
    Crossings read after the writes pass every lane check, so only the
    missing synchronization can flag them.
    """
    seed = seed_of("test_bcr_sync", "setup_writes_before_sync")
    plan = failover_plan(seed, mode=Mode.ECAL, crossings=60, failover_en=0)
    base = delays_for(plan.latencies, plan.remap, 0, slack=1)
    plan.delay = Delay(base.h_left, base.h_down, max(base.align, base.h_down + 1) + 2, 0)
    short = Delay(plan.delay.h_left, plan.delay.h_down, plan.delay.align - 2, 0)
    run = WriteRun(dut, plan)

    # senders follow the timer from reset, and a commit enables the lanes
    _, now = await run.start_from_reset()
    env, regs = run.env, run.regs
    run.apb = Apb(env)
    sent = env.timeline.start(now + 2)
    await shadow_free(run)

    # skip two crossings, a new orbit length, then read two again
    spacing = PHASES * (plan.delay.align + 8)
    shortened = await run.write_delay(short)
    await env.cycles(spacing)
    orbit_write = await run.setup_write(regs.REG_ORBIT_LEN, NEW_ORBIT,
                                        SetupWrite(0, orbit_len=NEW_ORBIT))
    env.timeline.set_orbit(NEW_ORBIT, env.timeline.locate(orbit_write)[0] + 1)
    await env.cycles(spacing)
    lengthened = await run.write_delay(plan.delay)
    await env.cycles(spacing)
    status = await run.apb.transfer(False, regs.REG_STATUS)
    synced_early = bool(status.data & regs.STATUS_BX_SYNCED_MASK)

    effect = env.timeline.start(env.timeline.locate(env.cycle)[0] + 6) + RESTART_PHASE
    await at_cycle(env, effect - 20 - BCR_EFFECT)
    await run.set_offset_for(effect)
    pulse = await run.restart_at(effect)
    await env.until(effect + PHASES * (plan.delay.align + 12))
    await run.finish()
    run.run_model()

    errors = ["BX_SYNCED set before the first BCR"] if synced_early else []
    if run.result.timeline.bcr_errors:
        errors.append(f"BCR errors in model cycles {run.result.timeline.bcr_errors}")

    # the stimulus reaches the cases: a skip, a second read and clean reads after the writes
    main = [rel for rel in run.result.releases["main"]
            if run.model_cycle(sent) <= rel.check_cycle < run.model_cycle(effect)]
    steps = [(later.bx - earlier.bx) % run.result.timeline.rx_orbit[later.check_cycle]
             for earlier, later in zip(main, main[1:])]
    clean = [rel for rel in main if rel.check_cycle > run.model_cycle(shortened)
             and all(rel.passed[lane] for lane in consumed_lanes("main", Mode.ECAL))]
    if 3 not in steps or not any(step > NEW_ORBIT // 2 for step in steps):
        errors.append(f"main point BX steps before the first BCR {sorted(set(steps))}, "
                      "no skip of two crossings or no second read")
    if not clean:
        errors.append("no crossing read after the writes passed every lane")

    # every frame up to the restart windows of the first BCR is flagged
    count, problems = unflagged(run, 0, run.model_cycle(pulse))
    errors += problems[:12]
    first_clean = min((rel.check_cycle for rel in clean), default=None)
    dut._log.info(f"writes in cycles {shortened}, {orbit_write} and {lengthened}, "
                  f"{len(clean)} crossings read clean before sync from model cycle "
                  f"{first_clean}, {count} whole frames before the first BCR")

    # and the model agrees frame by frame
    run.skip_windows.append(restart_skip(run.result.timeline, run.model_cycle(pulse)))
    errors += run.compare(since=run.model_cycle(sent)) + run.check_counters()
    errors += run.apb.problems
    assert not errors, "\n".join(errors[:20])


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = ["first_bcr_cycle", "bcr_after_sync", "setup_writes_before_sync"]


@pytest.mark.parametrize("testcase", TESTS)
def test_bcr_sync(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

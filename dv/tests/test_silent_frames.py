# ============================================================================
# test_silent_frames.py : no wrong, repeated or skipped frame without its flag
# ============================================================================
import logging
from copy import deepcopy
from dataclasses import dataclass, field
from types import SimpleNamespace
from typing import Callable, List, Optional

import cocotb
import pytest

import sim
from model import cluster, selector
from model.chip import OUT_CAND, OUT_MAXIMA, RESTART_MAIN_LAST, OutFrame, down_payload
from model.frames import FrameType, Mode, OutLane, output_type, parse_frame
from model.lanepath import SetupWrite, build_frame
from tb.cases import seed_of
from tb.env import Delay, Timeline
from tb.monitor import Received
from tb.restart import cut_with_gap, first_after_errors, main_reads_around
from test_commit_traffic import (ARM_LEAD, FRAME_WORDS, POOL, TWIN_LANE, TWIN_LOGICAL, TWIN_SHIFT,
                                 TrafficRun)
from test_failover import FailoverRun, checked_range, failover_plan, finished
from test_hcal_lut_bcr import PhaseMoveRun
from test_lane_path import delays_for
from test_registers import (ARMED, BX_SYNCED, MAIN_TO_HEADER, PARITY_INJECT, PHASES, SHADOW_FREE,
                            started)
from test_setup_traffic import crossings, write_at

SPACING      = 36
ORBIT_SPAN   = 500
NEIGHBOUR    = 2 * PHASES - 1
MAX_SKIP     = 31
SLOT0_ONLY   = 0
DEATH        = 16
BACK         = 30
MODULE       = "test_silent_frames"



# ----------------------------------------------------------------------------
# Judging the output lanes
# ----------------------------------------------------------------------------
@dataclass
class Verdict:
    """Frames of a run, sorted by whether they could reach a user unflagged and wrong."""

    clean: int = 0
    flagged: int = 0
    pairs: int = 0
    own_data: int = 0
    expected: int = 0
    lost: int = 0
    problems: List[str] = field(default_factory=list)


def sent_crossing(run: TrafficRun, bx: int, cycle: int) -> Optional[int]:
    """Latest crossing with BX ID ``bx`` that started before ``cycle``."""
    timeline = run.env.timeline
    latest = timeline.locate(cycle)[0]
    for crossing in range(latest, latest - 64, -1):
        if timeline.bx(crossing) == bx:
            return crossing
    return None


def as_sent(run: TrafficRun, lane: int, item) -> Optional[List[int]]:
    """The frame that the crossing's own inputs and epoch give, with every live lane passing."""
    frame = item.frame
    crossing = sent_crossing(run, frame.bx, item.cycle)
    counts = [count for count in range(len(run.banks)) if count & 0xF == frame.epoch]
    if crossing is None or not counts:
        return None
    bank = run.banks[counts[0]]
    image = run.pool[crossing % POOL]
    lanes = [list(image[logical]) if bank.lane_enable >> logical & 1 else [0] * 8
             for logical in range(len(image))]
    if bank.remap[TWIN_LOGICAL] == TWIN_LANE and bank.lane_enable >> TWIN_LOGICAL & 1:
        lanes[TWIN_LOGICAL] = list(run.pool[(crossing + TWIN_SHIFT) % POOL][TWIN_LOGICAL])

    mode = bank.chip_mode
    degraded = 0
    if lane == OutLane.HALO_LEFT:
        payload = lanes[0]
    elif lane == OutLane.HALO_DOWN:
        payload = down_payload(lanes)
    elif mode == Mode.SELECTOR:
        picked = selector.crossing_result(lanes, bank, frame.bx)
        payload = picked.max_words if lane == OutLane.MAXIMA else picked.cand_words
    else:
        outcome = cluster.crossing_result(lanes, bank)
        payload = outcome.max_words if lane == OutLane.MAXIMA else outcome.unerased_words
        degraded = int(outcome.parity_error)
    kind = output_type(mode, lane)
    if kind == FrameType.IDLE:
        return None
    return build_frame(frame.bx, bank.out_lane_id[lane], kind, payload, degraded, frame.epoch)


def step_bx(bx: int, orbit: int) -> int:
    """BX ID after one step, where a BX ID at or above a shorter orbit steps to 0 (5.4)."""
    return 0 if bx + 1 >= orbit else bx + 1


def is_clean(item) -> bool:
    return item.crc_ok and not item.frame.degraded and item.frame.ftype != FrameType.IDLE


def judge(run: TrafficRun, orbits: Callable[[int], set], settle: Optional[int] = None) -> Verdict:
    """Every frame from ``settle`` on against the model, in both directions.

    A frame sent clean must equal the model's frame in its cycle, and every
    frame of the model must be sent in its cycle. A crossing that the model
    sends clean must also leave clean, because a setup write or a parity error
    flags exactly the crossings that the model flags. A frame with a bad CRC
    counts as flagged, because the receiving chip drops it. Idle frames carry
    nothing and only their presence is checked.
    """
    env = run.env
    verdict = Verdict()
    first = env.moves[0] + run.delay.phase + MAIN_TO_HEADER + 2 * PHASES \
        if settle is None else settle
    last = env.cycle - FRAME_WORDS
    for lane, lane_frames in enumerate(run.result.frames):
        want = {frame.header_cycle + run.origin: frame for frame in lane_frames
                if first <= frame.header_cycle + run.origin <= last}
        seen = [item for item in env.monitors[lane].frames if first <= item.cycle <= last]
        judge_sent(run, lane, want, seen, orbits, verdict)
        judge_expected(lane, want, {item.cycle: item for item in seen}, verdict)
    return verdict


def judge_sent(run: TrafficRun, lane: int, want: dict, seen: list,
               orbits: Callable[[int], set], verdict: Verdict):
    """Frames the block sent, clean ones against the model and against each other.

    Two clean frames that follow each other must carry consecutive BX IDs
    under an orbit length in use around them. Every clean frame must carry a
    later crossing than any clean frame before it, by no more than the slots
    in between and the 31 crossings that a shortened delay can skip. A
    crossing repeated, reordered or skipped without a flag is then seen even
    where the model does the same.
    """
    previous = None
    newest = None
    for item in seen:
        frame = item.frame
        if not is_clean(item):
            if frame.ftype != FrameType.IDLE:
                verdict.flagged += 1
                if item.cycle not in want:
                    verdict.problems.append(f"lane {lane}, cycle {item.cycle}: flagged frame "
                                            f"BX {frame.bx} where the model has none")
            previous = None
            continue

        # content against the model, and against the data as sent where they differ
        model = want.get(item.cycle)
        if model is not None and model.words == item.words:
            verdict.clean += 1
        else:
            own = as_sent(run, lane, item) == item.words
            verdict.own_data += own
            expected = "none" if model is None else (
                f"BX {model.bx} epoch {model.epoch} degraded {int(model.degraded)}, "
                + ("payload" if model.words[1:9] != item.words[1:9] else "header")
                + " differs")
            verdict.problems.append(
                f"lane {lane}, cycle {item.cycle}: clean frame BX {frame.bx} epoch "
                f"{frame.epoch}, model {expected}, "
                + ("equal to the crossing's own data" if own else
                   "wrong for the crossing's own data"))

        # BX ID step from the frame just before
        if previous is not None and item.cycle - previous.cycle <= NEIGHBOUR:
            verdict.pairs += 1
            steps = {step_bx(previous.frame.bx, orbit) for orbit in orbits(item.cycle)}
            if frame.bx not in steps:
                kind = "repeated" if frame.bx == previous.frame.bx else "out of order"
                verdict.problems.append(
                    f"lane {lane}, cycle {item.cycle}: clean BX {frame.bx} follows clean "
                    f"BX {previous.frame.bx}, a crossing {kind} or skipped unflagged")
        previous = item

        # crossing order against every clean frame before
        crossing = sent_crossing(run, frame.bx, item.cycle)
        if crossing is None:
            verdict.problems.append(f"lane {lane}, cycle {item.cycle}: clean BX {frame.bx} "
                                    "names no crossing sent in the last 64")
            continue
        if newest is not None and crossing <= newest[0]:
            kind = "repeated" if crossing == newest[0] else "out of order"
            verdict.problems.append(
                f"lane {lane}, cycle {item.cycle}: clean BX {frame.bx} (crossing {crossing}) "
                f"after clean BX {newest[1]} (crossing {newest[0]}) in cycle {newest[2]}, "
                f"a crossing {kind} unflagged")
            continue
        if newest is not None:
            slots = -(-(item.cycle - newest[2]) // PHASES) + 1
            if crossing - newest[0] > slots + MAX_SKIP:
                verdict.problems.append(
                    f"lane {lane}, cycle {item.cycle}: clean BX {frame.bx} (crossing "
                    f"{crossing}) after clean BX {newest[1]} (crossing {newest[0]}) in cycle "
                    f"{newest[2]}, further ahead than a shortened delay can skip")
        newest = (crossing, frame.bx, item.cycle)


def judge_expected(lane: int, want: dict, seen: dict, verdict: Verdict):
    """Frames of the model, each sent in its cycle, and clean where the model has it clean."""
    for cycle in sorted(want):
        frame = want[cycle]
        item = seen.get(cycle)
        clean = not frame.degraded and frame.frame_type != FrameType.IDLE
        verdict.expected += clean
        if item is None:
            verdict.lost += clean
            state = "idle" if frame.frame_type == FrameType.IDLE else (
                "flagged" if frame.degraded else "clean")
            verdict.problems.append(f"lane {lane}, cycle {cycle}: no frame where the model "
                                    f"sends BX {frame.bx} {state}")
        elif clean and not is_clean(item):
            verdict.lost += 1
            got = "idle" if item.frame.ftype == FrameType.IDLE else (
                "with a bad CRC" if not item.crc_ok else "flagged")
            verdict.problems.append(f"lane {lane}, cycle {cycle}: BX {item.frame.bx} sent "
                                    f"{got}, the model sends BX {frame.bx} clean")


def orbits_around(history: List[tuple]) -> Callable[[int], set]:
    """Orbit lengths in use within ORBIT_SPAN cycles before a header."""
    def orbits(cycle: int) -> set:
        used = {orbit for start, orbit in history if start <= cycle}
        latest = [orbit for start, orbit in history if start <= cycle - ORBIT_SPAN]
        recent = {orbit for start, orbit in history if cycle - ORBIT_SPAN < start <= cycle}
        return ({latest[-1]} if latest else used) | recent
    return orbits


def report(run: TrafficRun, verdict: Verdict, label: str, least: int = 50):
    bench = run.bench
    run.env.dut._log.info(f"{label}: {verdict.expected} frames clean in the model, "
                          f"{verdict.clean} clean frames equal to the model, {verdict.flagged} "
                          f"flagged, {verdict.lost} clean in the model and not sent clean, "
                          f"{verdict.pairs} clean pairs in order, {len(verdict.problems)} "
                          f"problems, of which {verdict.own_data} clean frames hold the "
                          "crossing's own data")
    for text in verdict.problems[:24]:
        bench.note(f"{label}: {text}")
    bench.check(verdict.expected >= least and verdict.pairs >= least,
                f"{label}: only {verdict.expected} frames clean in the model and "
                f"{verdict.pairs} clean pairs checked, at least {least} expected")
    for cycle, text in run.env.monitor_errors()[:8]:
        bench.note(f"{label}: monitor, cycle {cycle}: {text}")


# ----------------------------------------------------------------------------
# Setup writes at a chosen schedule offset
# ----------------------------------------------------------------------------
def at_offset(run: TrafficRun, offset: int) -> Callable[[int], bool]:
    return lambda cycle: run.env.schedule_offset(cycle) == offset


async def timed_write(run: TrafficRun, address: int, value: int, write: SetupWrite,
                      completes: int) -> int:
    """A setup write whose second access cycle is ``completes``, recorded for the model."""
    done = await write_at(run, address, value, write, completes)
    crossing, phase = run.env.timeline.locate(done)
    run.env.dut._log.info(f"{run.bench.map.name(address)} 0x{value:08x} written in cycle "
                          f"{done}, phase {phase}, BX {run.env.timeline.bx(crossing)}")
    return done


async def delay_at_offset(run: TrafficRun, delay: Delay, offset: int) -> int:
    completes = run.env.next_cycle(at_offset(run, offset), 3)
    done = await timed_write(run, run.regs.REG_DELAY, delay.pack(),
                             SetupWrite(0, delay=(delay.h_left, delay.h_down, delay.align,
                                                  delay.phase)), completes)
    run.env.follow_delay(delay)
    return done


async def orbit_at(run: TrafficRun, orbit: int, completes: int) -> int:
    """ORBIT_LEN written for the block and its senders alike, from the next crossing on."""
    timeline = run.env.timeline
    done = await timed_write(run, run.regs.REG_ORBIT_LEN, orbit, SetupWrite(0, orbit_len=orbit),
                             completes)
    timeline.set_orbit(orbit, timeline.locate(done)[0] + 1)
    run.orbit = orbit
    return done


async def quiet_run(dut, name: str, mode: int = Mode.ECAL, orbit: int = 211,
                    offset: int = 9, slack: int = 1) -> TrafficRun:
    """Traffic with no BCR after the first, every read delay one crossing longer than needed.

    The run is started and has settled past its first read.
    """
    bench = await started(dut)
    run = TrafficRun(bench, mode, seed_of(MODULE, name), orbit, offset, natural_bcr=False)
    base = run.delay
    run.delay = Delay(base.h_left + slack, base.h_down + slack, base.align + slack, base.phase)
    await run.start()
    await crossings(run, run.delay.align + 4)
    return run


async def finish_quiet(run: TrafficRun):
    bench, regs = run.bench, run.regs
    await crossings(run, run.env.delay.align + 8)
    run.running = False
    await bench.expect(regs.REG_BCR_ERRORS, 0, what="setup writes are no BCR errors")
    await bench.expect(regs.REG_STATUS, BX_SYNCED, mask=BX_SYNCED, what="still synchronized")
    run.run_model()


# ----------------------------------------------------------------------------
# DELAY and ORBIT_LEN writes under traffic
# ----------------------------------------------------------------------------
WRITE_OFFSETS = list(range(8)) + [8, 9, 9, 8]


@cocotb.test()
async def release_phase_every_offset(dut):
    """RELEASE_PHASE raised and lowered at every schedule offset, the last two twice each."""
    run = await quiet_run(dut, "release_phase_every_offset")
    env = run.env

    lowered = []
    for index, offset in enumerate(WRITE_OFFSETS):
        now = env.delay
        lower = index % 2 == 1
        if now.phase == 0 or (now.phase < PHASES - 1 and not lower):
            target = int(run.rng.integers(now.phase + 1, PHASES))
        else:
            target = int(run.rng.integers(0, now.phase))
        lowered.append((offset, target < now.phase))
        await delay_at_offset(run, Delay(now.h_left, now.h_down, now.align, target), offset)
        await crossings(run, SPACING)
    await finish_quiet(run)

    run.bench.check({offset for offset, lower in lowered if lower} >= {8, 9}
                    and {offset for offset, lower in lowered if not lower} >= {8, 9},
                    f"offsets 8 and 9 not met in both directions: {lowered}")
    report(run, judge(run, lambda cycle: {run.orbit}), "RELEASE_PHASE")
    run.bench.finish()


@cocotb.test()
async def delays_every_offset(dut):
    """H_LEFT, H_DOWN and ALIGN grown and shrunk back at every schedule offset."""
    run = await quiet_run(dut, "delays_every_offset")
    base = run.delay
    grown = Delay(base.h_left + 1, base.h_down + 3, min(base.align + 9, 31), base.phase)
    for index, offset in enumerate(WRITE_OFFSETS):
        await delay_at_offset(run, grown if index % 2 == 0 else base, offset)
        await crossings(run, SPACING)
    await finish_quiet(run)
    report(run, judge(run, lambda cycle: {run.orbit}), "DELAY")
    run.bench.finish()


async def orbit_write(run: TrafficRun, orbit: int, low: int, high: int) -> int:
    """ORBIT_LEN written in phase 3 of a crossing whose BX ID lies in [low, high).

    The senders follow the new length from the next crossing on, from the BX
    ID that the old count reaches, as the model's timer does.
    """
    env = run.env
    timeline = env.timeline

    def fits(cycle: int) -> bool:
        crossing, phase = timeline.locate(cycle)
        return phase == 3 and low <= timeline.bx(crossing) < high

    return await orbit_at(run, orbit, env.next_cycle(fits, 4))


@cocotb.test()
async def orbit_below_bx(dut):
    """ORBIT_LEN written below the present BX ID twice, then raised again."""
    run = await quiet_run(dut, "orbit_below_bx", orbit=211, offset=9)
    history = [(0, run.orbit)]
    for orbit, low, high in ((97, 150, 200), (64, 80, 96), (150, 0, 64)):
        done = await orbit_write(run, orbit, low, high)
        history.append((done, orbit))
        await crossings(run, SPACING + 8)
    await crossings(run, SPACING)
    await finish_quiet(run)

    # the crossings after the last window must be clean again, or nothing was checked there
    verdict = judge(run, orbits_around(history))
    late = judge(run, orbits_around(history), settle=history[-1][0] + PHASES * (SPACING + 8))
    run.bench.check(late.clean >= 50, f"only {late.clean} clean frames after the window of the "
                    f"last ORBIT_LEN write, {late.flagged} flagged")

    # a clean frame read well after a write carries a BX ID below the new length
    reach = (run.delay.align + 3) * PHASES + MAIN_TO_HEADER
    for lane, monitor in enumerate(run.env.monitors):
        for item in monitor.frames:
            if item.frame.degraded or not item.crc_ok or item.frame.ftype == FrameType.IDLE:
                continue
            after = [orbit for done, orbit in history if done + reach <= item.cycle]
            if after and item.frame.bx >= after[-1]:
                verdict.problems.append(f"lane {lane}, cycle {item.cycle}: clean frame BX "
                                        f"{item.frame.bx} with ORBIT_LEN {after[-1]}")
    report(run, verdict, "ORBIT_LEN")
    run.bench.finish()


@cocotb.test()
async def orbit_before_halo_checks(dut):
    """ORBIT_LEN changed, above the BX ID, at the schedule offsets before the halo checks."""
    run = await quiet_run(dut, "orbit_before_halo_checks", orbit=211, offset=9)
    env = run.env
    history = [(0, run.orbit)]
    for index, offset in enumerate((0, 7, 0, 7)):
        orbit = 199 if index % 2 == 0 else 211
        timeline = env.timeline

        def fits(cycle: int) -> bool:
            crossing, _ = timeline.locate(cycle)
            return at_offset(run, offset)(cycle) and timeline.bx(crossing) < 150

        done = await orbit_at(run, orbit, env.next_cycle(fits, 3))
        history.append((done, orbit))
        await crossings(run, SPACING)
    await finish_quiet(run)
    report(run, judge(run, orbits_around(history)), "ORBIT_LEN")
    run.bench.finish()


@cocotb.test()
async def orbit_after_commit(dut):
    """ORBIT_LEN written right after a commit fires, while the old bank is still in use."""
    run = await quiet_run(dut, "orbit_after_commit", orbit=211, offset=9)
    bench, env, regs = run.bench, run.env, run.regs
    timeline = env.timeline
    history = [(0, run.orbit)]
    for orbit in (199, 211):
        while not 80 <= timeline.bx(timeline.locate(env.cycle)[0]) < 150:
            await crossings(run, 1)
        await bench.wait_status(SHADOW_FREE | ARMED, SHADOW_FREE, bench.free_wait(),
                                "shadow bank free")
        bank = run.mutate(run.banks[-1])
        await run.write_shadow(bank)
        crossing = bench.crossing_ahead(ARM_LEAD)
        await run.arm(crossing, bank)
        fire = bench.fire_cycle(crossing)

        def fits(cycle: int) -> bool:
            return cycle > fire and timeline.locate(cycle)[1] == 3

        done = await orbit_at(run, orbit, env.next_cycle(fits, 3))
        history.append((done, orbit))
        await bench.expect(regs.REG_STATUS, 0, mask=SHADOW_FREE, what="old bank still in use")
        await crossings(run, SPACING)
    await finish_quiet(run)
    bench.check(len(run.result.commit_cycles) == 3,
                f"the model fired {len(run.result.commit_cycles)} commits, expected 3")
    report(run, judge(run, orbits_around(history)), "ORBIT_LEN")
    bench.finish()


# ----------------------------------------------------------------------------
# PID and HCAL parity errors at chip mode changes
# ----------------------------------------------------------------------------
class ParityRun(TrafficRun):
    """HCAL traffic with banks whose LUT entries were written with inverted parity."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.injected = [False, False]

    async def write_shadow(self, bank, first_setup: Optional[int] = None):
        await super().write_shadow(bank, first_setup)
        physical = len(self.banks) & 1
        if self.injected[physical]:
            return
        self.injected[physical] = True
        bench, regs = self.bench, self.regs
        for word in range(16):
            if any(bank.pid_parity_bad[16 * word:16 * word + 16]):
                value = sum((bank.pid_lut[16 * word + entry] & 3) << (2 * entry)
                            for entry in range(16))
                await bench.put(regs.REG_CONTROL, PARITY_INJECT, what="parity inject")
                await bench.put(bench.map.shadow(regs.BK_PID_LUT0) + 4 * word, value,
                                what="PID LUT word with inverted parity")
        for slot, rows in enumerate(bank.hcal_parity_bad):
            for row, bad in enumerate(rows):
                if bad:
                    await bench.put(regs.REG_CONTROL, PARITY_INJECT, what="parity inject")
                    await bench.put(bench.map.hlut(regs.HLUT_SHADOW_BASE, slot, row),
                                    bank.hcal_lut[slot][row],
                                    what="match LUT row with inverted parity")


@cocotb.test()
async def parity_at_mode_change(dut):
    """ECAL and HCAL crossings side by side, each reading its own LUT with bad parity."""
    bench = await started(dut)
    run = ParityRun(bench, Mode.HCAL, seed_of(MODULE, "parity_at_mode_change"), 157, 11,
                    natural_bcr=False)
    hcal_bank = run.initial_bank()
    hcal_bank.route = [[next((index for index in entries if index is not None), 0), None, None,
                        None] for entries in hcal_bank.route]
    hcal_bank.hcal_parity_bad = [[slot == SLOT0_ONLY] * 128 for slot in range(4)]

    # the ECAL bank leaves the preshower lanes off, so every maximum reads PID entry 0
    ecal_bank = deepcopy(hcal_bank)
    ecal_bank.chip_mode = Mode.ECAL
    ecal_bank.lane_enable = (1 << 18) - 1
    ecal_bank.pid_lut = [int(value) for value in run.rng.integers(0, 4, 256)]
    ecal_bank.pid_parity_bad = [entry < 16 for entry in range(256)]
    ecal_bank.hcal_parity_bad = [[False] * 128 for _ in range(4)]

    await run.start(first_bank=hcal_bank)
    env = run.env
    for bank in (ecal_bank, hcal_bank) * 3:
        await env.until(run.free_at)
        await bench.wait_status(SHADOW_FREE | ARMED, SHADOW_FREE, bench.free_wait(),
                                "shadow bank free")
        await run.write_shadow(bank)
        await run.arm(bench.crossing_ahead(ARM_LEAD), bank)
        await crossings(run, 4)
    await run.finish()
    run.running = False
    run.run_model()

    modes = {}
    for rel in run.result.releases["main"]:
        modes[rel.bank.chip_mode] = modes.get(rel.bank.chip_mode, 0) + 1
    parity = sum(1 for frame in run.result.frames[0]
                 if frame.release is not None and frame.degraded
                 and not frame.release.degraded)
    env.dut._log.info(f"main releases per mode {modes}, {parity} maxima frames degraded by "
                      "parity alone in the model")
    bench.check(len(run.result.commit_cycles) == 7,
                f"the model fired {len(run.result.commit_cycles)} commits, expected 7")
    bench.check(parity >= 40, f"only {parity} crossings degraded by parity in the model")
    report(run, judge(run, lambda cycle: {run.orbit}), "parity")
    bench.finish()


# ----------------------------------------------------------------------------
# A lane moved straight back from the spare to its primary
# ----------------------------------------------------------------------------
async def straight_back(dut, name: str, standby: bool):
    plan = failover_plan(seed_of(MODULE, name), crossings=72, align=12, spare_idle=standby)
    run = FailoverRun(dut, plan)
    run.kill(0, DEATH, BACK)
    run.move(0, DEATH + 1, BACK)
    await run.start()
    await run.sync()
    clear = BACK + plan.delay.align + 8
    await run.failover_clear(clear)
    await finished(run)

    first, last = checked_range(run)
    errors, degraded = run.silent_errors(first, last)
    dut._log.info(f"degraded maxima crossings {degraded}")
    assert not errors, "\n".join(errors[:8])

    # the points stay latched on a spare that no longer carries the lane until the clear
    cost = [crossing for crossing in range(BACK, BACK + 4) if crossing not in degraded]
    assert not cost, f"crossings {cost} after the move back are not degraded"
    late = [crossing for crossing in degraded if crossing >= clear - plan.delay.align + 3]
    assert not late, f"crossings {late} degraded after the clear"


@cocotb.test()
async def spare_straight_back(dut):
    """The sender leaves the spare for the primary at once, and the spare falls silent."""
    await straight_back(dut, "spare_straight_back", standby=False)


@cocotb.test()
async def spare_straight_back_standby(dut):
    """The sender leaves the spare for the primary at once, and the spare sends standby frames."""
    await straight_back(dut, "spare_straight_back_standby", standby=True)


# ----------------------------------------------------------------------------
# Selector crossings restarted early by the first BCR
# ----------------------------------------------------------------------------
SELECTOR_SLOTS = [(40, 0, 4), (40, 1, 4), (40, 2, 4)]


async def selector_restart(dut, gap: int):
    """Senders follow the timer from reset, and the first BCR moves only its phase.

    The crossing in flight at the BCR is cut and the next one starts ``gap``
    cycles after it. That next crossing passes every lane, and the move
    flags it, so it must leave whole, degraded and right. The frame of the
    cut crossing is flagged and cut short, and its header still names it.
    """
    seed = seed_of(MODULE, "selector_restart") + gap
    plan = failover_plan(seed, mode=Mode.SELECTOR, crossings=60, failover_en=0,
                         source_kind=0x0F0F, sel_slots=list(SELECTOR_SLOTS))
    plan.delay = delays_for(plan.latencies, plan.remap, 0, slack=1)
    run = PhaseMoveRun(dut, plan)
    origin, now = await run.start_from_reset()
    cycle, phase = await cut_with_gap(run, origin + PHASES * (now + 30), gap)

    # the first crossing released after the BCR
    before, after = main_reads_around(run, cycle, gap)
    assert all(after.passed[lane] for lane in range(16)), \
        "the first crossing after the BCR does not pass every source lane in the model"
    assert after.degraded, "the first crossing after the moving first BCR is clean in the model"

    # Every selector frame around the BCR, clean ones against the model. Frames
    # whose header leaves after the restart window are defined again, so they
    # are compared whether flagged or not, because the move flags them all.
    bcr = run.model_cycle(cycle)
    errors, compared = [], 0
    for lane in (OUT_MAXIMA, OUT_CAND):
        for frame in run.result.frames[lane]:
            if not bcr - 4 * PHASES <= frame.header_cycle <= bcr + 12 * PHASES:
                continue
            words, present = run.out_words(lane, frame.header_cycle)
            parsed = parse_frame(words)
            in_window = frame.header_cycle <= bcr + RESTART_MAIN_LAST
            if not all(present) or not parsed.ok or (parsed.frame.degraded and in_window):
                continue
            if words != frame.words:
                errors.append(f"lane {lane}, BX {frame.bx}, model cycle {frame.header_cycle}: "
                              f"frame {[hex(word) for word in words[:9]]} differs from "
                              f"the model, degraded there {int(frame.degraded)}")
            else:
                compared += 1
        cut = run.result.frame_at(lane, before.check_cycle + MAIN_TO_HEADER)
        words, _ = run.out_words(lane, cut.header_cycle)
        if words[0] != cut.words[0] or not cut.degraded:
            errors.append(f"lane {lane}: the header of the crossing cut by the BCR is "
                          f"{hex(words[0])}, model {hex(cut.words[0])}, degraded there "
                          f"{int(cut.degraded)}")
        errors += first_after_errors(run, lane, after)
    candidates = sum(1 for word in after_words(run, after) if word)
    dut._log.info(f"BCR in phase {phase}: crossings {gap} cycles apart, {compared} frames "
                  f"equal to the model, {candidates} candidates in the first crossing after it")
    assert candidates, "the first crossing after the BCR selects no candidate"
    assert compared, "no frame after the restart window compared with the model"
    assert not errors, "\n".join(errors[:8])


def after_words(run: PhaseMoveRun, rel) -> List[int]:
    words = []
    for lane in (OUT_MAXIMA, OUT_CAND):
        words += run.result.frame_at(lane, rel.check_cycle + MAIN_TO_HEADER).words[1:9]
    return words


@cocotb.test()
async def selector_restart_gap3(dut):
    """Selector mode, the first BCR starts the next crossing three cycles after the last."""
    await selector_restart(dut, 3)


@cocotb.test()
async def selector_restart_gap6(dut):
    """Selector mode, the first BCR starts the next crossing six cycles after the last."""
    await selector_restart(dut, 6)


@cocotb.test()
async def selector_restart_gap9(dut):
    """Selector mode, the first BCR starts the next crossing nine cycles after the last."""
    await selector_restart(dut, 9)


# ----------------------------------------------------------------------------
# The judge on frame lists made in Python
# ----------------------------------------------------------------------------
PROBE_CROSSINGS = 80
PROBE_ALIGN     = 4
PROBE_ORBIT     = 211
PROBE_LOST      = 40


def probe_frame(crossing: int, bx: int, degraded: int = 0) -> List[int]:
    payload = [(crossing << 8) | word for word in range(8)]
    return build_frame(bx, 5, FrameType.MAXIMA, payload, degraded, 1)


def probe_run(model: dict, sent: dict) -> SimpleNamespace:
    """A maxima lane whose slots carry the frames of ``model`` and ``sent``.

    Both map a slot, which is the crossing that the slot should carry, to the
    frame words. The other output lanes stay empty.
    """
    timeline = Timeline(orbit=PROBE_ORBIT, offset=0)
    timeline.restart(0)

    def header(slot: int) -> int:
        return timeline.start(slot + PROBE_ALIGN) + MAIN_TO_HEADER

    def received(slot: int, words: List[int]) -> Received:
        parsed = parse_frame(words)
        return Received(header(slot), parsed.frame, parsed.ok, list(words))

    def expected(slot: int, words: List[int]) -> OutFrame:
        frame = parse_frame(words).frame
        return OutFrame(lane=OutLane.MAXIMA, header_cycle=header(slot), words=list(words),
                        bx=frame.bx, frame_type=frame.ftype, degraded=bool(frame.degraded),
                        epoch=frame.epoch)

    monitors = [SimpleNamespace(frames=[], errors=[]) for _ in OutLane]
    monitors[OutLane.MAXIMA].frames = [received(slot, words)
                                       for slot, words in sorted(sent.items())]
    frames = [[] for _ in OutLane]
    frames[OutLane.MAXIMA] = [expected(slot, words) for slot, words in sorted(model.items())]
    env = SimpleNamespace(timeline=timeline, moves=[0], monitors=monitors,
                          cycle=header(PROBE_CROSSINGS) + FRAME_WORDS,
                          dut=SimpleNamespace(_log=logging.getLogger(MODULE)))
    env.monitor_errors = lambda: [error for monitor in monitors for error in monitor.errors]
    run = SimpleNamespace(env=env, delay=Delay(0, 1, PROBE_ALIGN, 0), origin=0, banks=[],
                          result=SimpleNamespace(frames=frames), problems=[])
    run.bench = SimpleNamespace(note=run.problems.append,
                                check=lambda held, text: held or run.problems.append(text))
    return run


def probe_lane() -> dict:
    timeline = Timeline(orbit=PROBE_ORBIT, offset=0)
    timeline.restart(0)
    return {slot: probe_frame(slot, timeline.bx(slot)) for slot in range(PROBE_CROSSINGS)}


def probe_flag(words: List[int]) -> List[int]:
    frame = parse_frame(words).frame
    return build_frame(frame.bx, frame.lane_id, frame.ftype, frame.payload, 1, frame.epoch)


def probe_problems(model: dict, sent: dict, errors=()) -> List[str]:
    run = probe_run(model, sent)
    run.env.monitors[OutLane.MAXIMA].errors = list(errors)
    report(run, judge(run, lambda cycle: {PROBE_ORBIT}), "probe")
    return run.problems


def test_judge_passes_exact_lane():
    assert probe_problems(probe_lane(), probe_lane()) == []


def test_judge_catches_lost_frame():
    sent = probe_lane()
    del sent[PROBE_LOST]
    problems = probe_problems(probe_lane(), sent)
    assert any("no frame where the model sends BX" in text for text in problems), problems


def test_judge_catches_flag_the_model_lacks():
    sent = probe_lane()
    sent[PROBE_LOST] = probe_flag(sent[PROBE_LOST])
    problems = probe_problems(probe_lane(), sent)
    assert any("flagged, the model sends" in text for text in problems), problems


def test_judge_catches_every_frame_flagged():
    sent = {slot: probe_flag(words) for slot, words in probe_lane().items()}
    problems = probe_problems(probe_lane(), sent)
    assert sum("flagged, the model sends" in text for text in problems) >= 24, problems


def test_judge_catches_repeat_after_flags():
    """A crossing sent again clean after two flagged slots, by the model and the block alike."""
    lane = probe_lane()
    for slot in (PROBE_LOST + 1, PROBE_LOST + 2):
        lane[slot] = probe_flag(lane[slot])
    lane[PROBE_LOST + 3] = lane[PROBE_LOST]
    problems = probe_problems(lane, dict(lane))
    assert any("a crossing repeated unflagged" in text for text in problems), problems


def test_judge_catches_reorder_after_flags():
    lane = probe_lane()
    for slot in (PROBE_LOST + 1, PROBE_LOST + 2):
        lane[slot] = probe_flag(lane[slot])
    lane[PROBE_LOST + 3] = lane[PROBE_LOST - 1]
    problems = probe_problems(lane, dict(lane))
    assert any("a crossing out of order unflagged" in text for text in problems), problems


def test_judge_fails_monitor_error():
    problems = probe_problems(probe_lane(), probe_lane(), [(500, "maxima: gap of 3 zero words")])
    assert any("monitor, cycle 500" in text for text in problems), problems


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [
    "release_phase_every_offset",
    "delays_every_offset",
    "orbit_below_bx",
    "orbit_before_halo_checks",
    "orbit_after_commit",
    "parity_at_mode_change",
    "spare_straight_back",
    "spare_straight_back_standby",
    "selector_restart_gap3",
    "selector_restart_gap6",
    "selector_restart_gap9",
]
KNOWN: dict = {}


@pytest.mark.parametrize("testcase", [pytest.param(name, marks=KNOWN[name]) if name in KNOWN
                                      else name for name in TESTS])
def test_silent_frames(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

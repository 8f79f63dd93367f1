# ============================================================================
# test_hcal_entry_pair.py : HCAL crossings on the combiner's two ECAL entries
# ============================================================================
import random
from dataclasses import dataclass, field
from typing import Dict, List, Sequence, Tuple

import cocotb
import numpy as np
import pytest

import sim
from model import hcal, showers
from model.chip import RESTART_FIRST, RESTART_HALO_LAST, RESTART_MAIN_LAST, OutFrame
from model.config import BankConfig
from model.frames import FRAME_WORDS, FrameType, Mode, OutLane, output_type, parse_frame
from model.lanepath import NUM_LANES, PHASES, build_frame
from tb.cases import seed_of
from tb.env import MAIN_TO_HEADER
from tb.monitor import Received
from test_failover import failover_plan
from test_hcal_repeated_bx import RepeatRun, combined, ecal_words, match_tables
from test_lane_path import delays_for

MODULE         = "test_hcal_entry_pair"
ECAL_LANES     = range(hcal.ECAL_LANE0, hcal.ECAL_LANE0 + hcal.ECAL_LANES)
TOWER_LANES    = range(16)
TOWER_LATENCY  = (10, 19)
ECAL_LATENCIES = {"ahead": 2, "level": 15, "behind": 28}
FIRST_BCR      = 30
SPACING        = 16
JUMP           = 7
ERROR_WINDOW   = 32
TAIL           = 8
CUT_BEFORE     = FRAME_WORDS - 1
CUT_AFTER      = RESTART_FIRST - 1
HALO_LANES     = (OutLane.HALO_LEFT, OutLane.HALO_DOWN)

# Restart kinds, as BX IDs below the crossing in progress that the restart loads
KINDS = {
    "repeat": 0,
    "keep":   -1,
    "jump":   -JUMP,
    "back":   2,
}

# Combiner timing from the main release check. A crossing's entry is filled with word 8
# of the main stream and is seen from the cycle after, and block b is looked up at
# offset LOOKUP_FIRST + b.
ENTRY_SEEN     = 11
LOOKUP_FIRST   = 13
LOOKUP_LAST    = 20


# ----------------------------------------------------------------------------
# Plan
# ----------------------------------------------------------------------------
def entry_plan(seed: int, release_phase: int, ecal_latency: int):
    """Other lanes about a crossing late, the ECAL maxima lanes at ``ecal_latency`` cycles.

    The read delays are the smallest the latest lane allows, so a restart meets the
    latest frames close to their check.
    """
    plan = failover_plan(seed, mode=Mode.HCAL, failover_en=0)
    rng = random.Random(seed)
    latencies = [rng.randrange(*TOWER_LATENCY) for _ in range(NUM_LANES)]
    for lane in ECAL_LANES:
        latencies[plan.remap[lane]] = ecal_latency
    plan.latencies = latencies
    plan.delay = delays_for(latencies, plan.remap, release_phase)
    plan.route, plan.hcal_lut = match_tables(np.random.default_rng(seed))
    return plan


# ----------------------------------------------------------------------------
# Combiner entries
# ----------------------------------------------------------------------------
@dataclass
class Entry:
    index: int
    seen: int
    bx: int
    ecal: Tuple[Tuple[int, ...], ...]

    @property
    def energy(self) -> bool:
        return any(word & hcal.ET_MAX for words in self.ecal for word in words)


@dataclass
class Placement:
    """An HCAL crossing whose lookups meet entries other than its own alone."""

    index: int
    check: int
    bx: int
    hcal_energy: bool
    kinds: set = field(default_factory=set)
    others: List[Entry] = field(default_factory=list)
    both_energy: bool = False
    shows: bool = False


def ecal_of(rel) -> Tuple[Tuple[int, ...], ...]:
    return tuple(tuple(rel.lanes[lane]) for lane in ECAL_LANES)


def with_ecal(lanes: Sequence[Sequence[int]], ecal) -> List[List[int]]:
    mixed = [list(words) for words in lanes]
    for position, lane in enumerate(ECAL_LANES):
        mixed[lane] = list(ecal[position])
    return mixed


def placements(releases) -> List[Placement]:
    """Main releases whose lookups see both entries with their BX ID, neither, or only an
    entry of another crossing with it.

    An entry is filled only when the next check comes a whole crossing later or more,
    because a restart cuts the main stream at the next evaluation.
    """
    mains = sorted(releases, key=lambda rel: rel.check_cycle)
    entries = []
    for index, rel in enumerate(mains):
        following = mains[index + 1].check_cycle if index + 1 < len(mains) else None
        if following is None or following - rel.check_cycle >= PHASES:
            entries.append(Entry(index, rel.check_cycle + ENTRY_SEEN, rel.bx, ecal_of(rel)))

    found = []
    for index, rel in enumerate(mains):
        energy = any(any(rel.lanes[lane]) for lane in TOWER_LANES)
        placed = Placement(index, rel.check_cycle, rel.bx, energy)
        for offset in range(LOOKUP_FIRST, LOOKUP_LAST + 1):
            held = [entry for entry in entries if entry.seen <= rel.check_cycle + offset][-2:]
            matching = [entry for entry in held if entry.bx == rel.bx]
            if len(matching) == 2:
                placed.kinds.add("same")
            elif not matching:
                placed.kinds.add("neither")
            elif matching[0].index != index:
                placed.kinds.add("other")
            else:
                continue
            placed.others += [entry for entry in held
                              if entry.index != index and entry not in placed.others]
            placed.both_energy |= len(held) == 2 and all(entry.energy for entry in held) \
                and held[0].ecal != held[1].ecal

        if placed.kinds and energy:
            own = combined(rel.lanes, rel.lanes, rel.bank)
            placed.shows = any(combined(rel.lanes, with_ecal(rel.lanes, entry.ecal), rel.bank)
                               != own for entry in placed.others)
        if placed.kinds:
            found.append(placed)
    return found


# ----------------------------------------------------------------------------
# Output lanes in both directions
# ----------------------------------------------------------------------------
@dataclass
class Tally:
    equal: int = 0
    clean: int = 0
    flagged: int = 0
    checked: int = 0
    cut: int = 0
    problems: List[str] = field(default_factory=list)


def window_of(lane: int, pulse: int) -> Tuple[int, int]:
    last = RESTART_HALO_LAST if lane in HALO_LANES else RESTART_MAIN_LAST
    return pulse + RESTART_FIRST, pulse + last


def judge(expected, received, pulses: Sequence[int], banks: Dict, begin: int, end: int,
          at_pins) -> Tally:
    """Every frame from ``begin`` to ``end`` against the model's frame in its cycle.

    A whole frame in a restart window must carry the lane ID and type of its epoch's
    bank and be flagged, idle frames excepted. Every other frame must equal the model's,
    and every model frame must be seen. The monitors drop the frame in progress when a
    BCR is driven, so a model frame beside a pulse is read from the pins with
    ``at_pins(lane, cycle)``, and only a frame that the restart cut short may be missing.
    """
    tally = Tally()
    for lane in range(len(expected)):
        windows = [window_of(lane, pulse) for pulse in pulses]
        want = {cycle: frame for cycle, frame in expected[lane].items() if begin <= cycle <= end}
        seen = {item.cycle: item for item in received[lane] if begin <= item.cycle <= end}

        for cycle, item in sorted(seen.items()):
            frame = item.frame
            if any(first <= cycle <= last for first, last in windows):
                bank = banks.get(frame.epoch)
                kind = output_type(bank.chip_mode, lane) if bank else None
                idle = kind == FrameType.IDLE
                if bank is None or frame.lane_id != bank.out_lane_id[lane] \
                        or frame.ftype != kind:
                    tally.problems.append(f"lane {lane}, cycle {cycle}: frame in a restart "
                                          f"window with lane ID {frame.lane_id} type "
                                          f"{int(frame.ftype)} epoch {frame.epoch}")
                elif not item.crc_ok or (not idle and not frame.degraded):
                    tally.problems.append(f"lane {lane}, cycle {cycle}: BX {frame.bx} in a "
                                          f"restart window, degraded {int(frame.degraded)}, "
                                          f"CRC good {int(item.crc_ok)}")
                else:
                    tally.flagged += not idle
                continue

            model = want.get(cycle)
            if model is None:
                tally.problems.append(f"lane {lane}, cycle {cycle}: BX {frame.bx} where the "
                                      f"model sends no frame")
            elif model.words != item.words:
                part = "payload" if model.words[1:9] != item.words[1:9] else "header"
                tally.problems.append(f"lane {lane}, cycle {cycle}: BX {frame.bx} degraded "
                                      f"{int(frame.degraded)}, model BX {model.bx} degraded "
                                      f"{int(model.degraded)}, {part} differs")
            else:
                tally.equal += 1
                tally.clean += not model.degraded

        for cycle, model in sorted(want.items()):
            if cycle in seen or any(first <= cycle <= last for first, last in windows):
                continue
            if any(pulse - CUT_BEFORE <= cycle <= pulse + CUT_AFTER for pulse in pulses):
                words, present = at_pins(lane, cycle)
                if not all(present) or not parse_frame(words).ok:
                    tally.cut += 1
                elif words != model.words:
                    tally.problems.append(f"lane {lane}, cycle {cycle}: whole frame beside a "
                                          f"BCR differs from the model's BX {model.bx}")
                else:
                    tally.checked += 1
                continue
            tally.problems.append(f"lane {lane}, cycle {cycle}: no frame where the model sends "
                                  f"BX {model.bx} degraded {int(model.degraded)}")
    return tally


# ----------------------------------------------------------------------------
# Test body
# ----------------------------------------------------------------------------
def first_restart(release_phase: int, latency_index: int) -> Tuple[str, int]:
    """Kind and timer phase of the first BCR, rotated over the cases."""
    names = list(KINDS)
    kind = names[(release_phase + latency_index) % len(names)]
    phase = (release_phase + 3 * latency_index) % PHASES
    if kind == "keep" and phase == 0:
        phase = PHASES // 2
    return kind, phase


async def entry_pairs(dut, release_phase: int, latency_name: str):
    """A first BCR, then BCR errors of every kind in every timer phase, in HCAL mode.

    Every crossing carries new ECAL maxima with nonzero ET on all 32 entries, so two
    entries always differ. The first BCR leaves the crossings after it clean, and the
    errors place the cut crossings of every restart offset on the combiner's entries.
    """
    names = list(ECAL_LATENCIES)
    latency_index = names.index(latency_name)
    seed = seed_of(MODULE, "entry_pairs") + 100 * latency_index + release_phase
    plan = entry_plan(seed, release_phase, ECAL_LATENCIES[latency_name])
    run = RepeatRun(dut, plan)
    origin, now = await run.start_from_reset()
    env = run.env

    # first BCR
    kind, phase = first_restart(release_phase, latency_index)
    effect = origin + PHASES * (now + FIRST_BCR) + phase
    await run.aim(effect, KINDS[kind])
    planned = [(kind, phase)]

    # BCR errors, one per kind and timer phase
    for kind, back in KINDS.items():
        for phase in range(PHASES):
            if kind == "keep" and phase == 0:
                continue
            effect += PHASES * SPACING + phase
            await run.aim(effect, back)
            planned.append((kind, phase))
    await env.until(effect + PHASES * (ERROR_WINDOW + plan.delay.align + TAIL))
    await run.finish()
    run.run_model()

    # restarts as planned
    timeline = run.result.timeline
    pulses = [run.model_cycle(cycle) for cycle in env.moves]
    assert timeline.jumps == pulses, f"model jumps {timeline.jumps}, bench moves {pulses}"
    assert len(pulses) == len(planned), f"{len(pulses)} moves for {len(planned)} BCRs"
    assert timeline.bcr_errors == pulses[1:], timeline.bcr_errors
    assert run.result.commit_cycles, "the commit to the HCAL bank never fired"

    # every frame in both directions
    expected = [{frame.header_cycle + origin: frame for frame in lane_frames}
                for lane_frames in run.result.frames]
    begin = env.timeline.start(now + 2) + MAIN_TO_HEADER
    tally = judge(expected, [monitor.frames for monitor in env.monitors], env.moves,
                  run.banks(), begin, env.cycle - FRAME_WORDS - 1,
                  lambda lane, cycle: run.out_words(lane, run.model_cycle(cycle)))
    problems = list(tally.problems)
    problems += [f"monitor, cycle {cycle}: {text}" for cycle, text in env.monitor_errors()
                 if cycle >= begin]
    problems += run.check_counters()

    # HCAL crossings placed on the entries, by the restart before them
    found = placements(run.result.releases["main"])
    by_kind = {name: {"same": 0, "neither": 0, "other": 0, "both": 0} for name in KINDS}
    unlit = 0
    for placed in found:
        if not placed.hcal_energy:
            unlit += 1
            continue
        header = placed.check + MAIN_TO_HEADER
        before = [number for number, pulse in enumerate(pulses) if pulse < placed.check]
        if not any(RESTART_FIRST <= header - pulse <= RESTART_MAIN_LAST for pulse in pulses):
            problems.append(f"main check in model cycle {placed.check} (BX {placed.bx}): "
                            f"lookups meet {sorted(placed.kinds)} entries, and the header "
                            f"leaves outside every restart window")
        if not before or not placed.shows:
            continue
        tally_of = by_kind[planned[before[-1]][0]]
        for name in placed.kinds:
            tally_of[name] += 1
        tally_of["both"] += placed.both_energy

    dut._log.info(f"RELEASE_PHASE {release_phase}, ECAL lanes {latency_name} "
                  f"({ECAL_LATENCIES[latency_name]} cycles), DELAY {plan.delay}, first BCR "
                  f"{planned[0]}, {len(pulses)} moves")
    dut._log.info(f"{tally.equal} frames equal to the model ({tally.clean} clean), "
                  f"{tally.checked} whole at the pins beside a BCR, {tally.flagged} flagged in "
                  f"the windows, {tally.cut} cut")
    dut._log.info(f"HCAL crossings on the entries that another entry would change, by restart "
                  f"kind: {by_kind}, and {unlit} crossings without HCAL energy on them")
    assert not problems, f"{len(problems)} problems:\n" + "\n".join(problems[:24])
    assert tally.clean >= 40, f"only {tally.clean} clean frames"

    # At RELEASE_PHASE 9 the first main check after a restart comes nine cycles after it,
    # so no main stream is cut and no crossing with HCAL energy can be placed.
    if release_phase == PHASES - 1:
        lit = [placed.check for placed in found if placed.hcal_energy]
        assert not lit, f"crossings placed at RELEASE_PHASE 9, main checks {lit}"
        return
    repeat = by_kind["repeat"]
    assert repeat["same"] + repeat["other"], "no restart onto the BX ID just sent placed an " \
        "HCAL crossing on another crossing's entry with its BX ID"
    for name in ("keep", "jump"):
        assert by_kind[name]["neither"], f"no {name} restart placed an HCAL crossing on " \
            "two entries of other BX IDs"
    assert by_kind["keep"]["both"], "no HCAL crossing met two held entries with ECAL energy"


# ----------------------------------------------------------------------------
# Cases, one cocotb test per release phase and ECAL lane latency
# ----------------------------------------------------------------------------
def case_name(release_phase: int, latency_name: str) -> str:
    return f"phase{release_phase}_{latency_name}"


def _case(release_phase: int, latency_name: str):
    async def case(dut):
        await entry_pairs(dut, release_phase, latency_name)

    case.__name__ = case.__qualname__ = case_name(release_phase, latency_name)
    case.__doc__ = (f"RELEASE_PHASE {release_phase}, ECAL maxima lanes "
                    f"{ECAL_LATENCIES[latency_name]} cycles late.")
    return cocotb.test()(case)


for _phase in range(PHASES):
    for _name in ECAL_LATENCIES:
        globals()[case_name(_phase, _name)] = _case(_phase, _name)


# ----------------------------------------------------------------------------
# Probes of the placement finder and the judge
# ----------------------------------------------------------------------------
@dataclass
class ProbeRelease:
    check_cycle: int
    bx: int
    lanes: List[List[int]]
    bank: BankConfig


def probe_releases(checks: Sequence[int], bx_ids: Sequence[int]) -> List[ProbeRelease]:
    """HCAL releases with showers and new ECAL maxima, at the given checks and BX IDs."""
    rng = np.random.default_rng(seed_of(MODULE, "probes"))
    route, lut = match_tables(rng)
    bank = BankConfig(chip_mode=Mode.HCAL, route=route, hcal_lut=lut,
                      lane_enable=sum(1 << lane for lane in range(22)))
    releases = []
    for check, bx in zip(checks, bx_ids):
        lanes = showers.crossing_payloads(showers.shower_image(rng, showers=8, max_energy=350))
        for lane in ECAL_LANES:
            lanes[lane] = ecal_words(rng)
        releases.append(ProbeRelease(check, bx, lanes, bank))
    return releases


def test_no_placement_in_steady_running():
    assert placements(probe_releases(range(0, 80, 10), range(100, 108))) == []


def test_placement_after_repeat():
    checks = [0, 10, 20, 23, 33, 43, 53]
    found = placements(probe_releases(checks, [100, 101, 102, 102, 103, 104, 105]))
    assert [placed.check for placed in found] == [20]
    assert "other" in found[0].kinds and found[0].shows


def test_placement_after_kept_bx():
    checks = [0, 10, 20, 23, 33, 43, 53]
    found = placements(probe_releases(checks, [100, 101, 102, 103, 104, 105, 106]))
    assert [placed.check for placed in found] == [20]
    assert found[0].kinds == {"neither"} and found[0].both_energy and found[0].shows


def test_placement_on_two_entries_of_one_bx():
    checks = [0, 10, 20, 30, 40, 50]
    found = placements(probe_releases(checks, [100, 101, 101, 102, 103, 104]))
    assert [placed.check for placed in found] == [20]
    assert found[0].kinds == {"same"}


def probe_lanes(header: int, degraded: int = 0, payload_change: int = 0):
    """One maxima frame of epoch 1, as the model and as the pins give it."""
    bank = BankConfig(chip_mode=Mode.HCAL)
    payload = [0x1234 + word for word in range(8)]
    words = build_frame(77, bank.out_lane_id[0], FrameType.MAXIMA, payload, 0, 1)
    model = OutFrame(lane=0, header_cycle=header, words=words, bx=77,
                     frame_type=FrameType.MAXIMA, degraded=False, epoch=1)
    payload[2] ^= payload_change
    seen = build_frame(77, bank.out_lane_id[0], FrameType.MAXIMA, payload, degraded, 1)
    received = Received(header, parse_frame(seen).frame, True, seen)
    return model, received, {1: bank}


def probe_judge(model, received, banks, pulses=(), pins=None):
    expected = [{model.header_cycle: model}] if model else [{}]
    seen = [[received]] if received else [[]]
    return judge(expected, seen, list(pulses), banks, 0, 1000,
                 lambda lane, cycle: pins or ([0] * FRAME_WORDS, [0] * FRAME_WORDS))


def test_judge_passes_equal_frame():
    model, received, banks = probe_lanes(500)
    tally = probe_judge(model, received, banks)
    assert tally.problems == [] and tally.clean == 1


def test_judge_catches_changed_missing_and_extra_frames():
    model, received, banks = probe_lanes(500, payload_change=1)
    assert len(probe_judge(model, received, banks).problems) == 1
    assert len(probe_judge(model, None, banks).problems) == 1
    assert len(probe_judge(None, received, banks).problems) == 1


def test_judge_window_needs_the_flag():
    model, received, banks = probe_lanes(500)
    assert len(probe_judge(None, received, banks, pulses=[480]).problems) == 1
    _, flagged, _ = probe_lanes(500, degraded=1, payload_change=1)
    tally = probe_judge(None, flagged, banks, pulses=[480])
    assert tally.problems == [] and tally.flagged == 1


def test_judge_reads_frames_beside_a_pulse_at_the_pins():
    model, _, banks = probe_lanes(500)
    _, changed, _ = probe_lanes(500, payload_change=1)
    whole = (changed.words, [1] * FRAME_WORDS)
    assert len(probe_judge(model, None, banks, pulses=[502], pins=whole).problems) == 1
    assert probe_judge(model, None, banks, pulses=[502]).cut == 1
    equal = (model.words, [1] * FRAME_WORDS)
    assert probe_judge(model, None, banks, pulses=[502], pins=equal).checked == 1


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [case_name(phase, name) for phase in range(PHASES) for name in ECAL_LATENCIES]


@pytest.mark.parametrize("testcase", TESTS)
def test_hcal_entry_pair(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

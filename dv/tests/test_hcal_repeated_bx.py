# ============================================================================
# test_hcal_repeated_bx.py : HCAL combination across BCRs that repeat a BX ID
# ============================================================================
from dataclasses import dataclass, field
from typing import Dict, List, Optional, Sequence, Tuple

import cocotb
import numpy as np
import pytest

import sim
from model import cluster, hcal, showers
from model.chip import OUT_MAXIMA
from model.config import BankConfig
from model.frames import FRAME_WORDS, FrameType, Mode, OutLane, is_marker, parse_frame
from model.lanepath import BCR_EFFECT, PHASES, build_frame
from tb.cases import seed_of
from tb.env import Delay
from test_failover import failover_plan
from test_hcal_lut_bcr import PhaseMoveRun
from test_lane_path import at_cycle, delays_for, restart_flags, restart_skip, schedule_starts

MODULE        = "test_hcal_repeated_bx"
ECAL_LANES    = range(hcal.ECAL_LANE0, hcal.ECAL_LANE0 + hcal.ECAL_LANES)
MATCH_SLOTS   = (0, 1)
MATCH_DENSITY = 0.75
ECAL_ET_MAX   = 300
SHOWERS       = 8
SHOWER_ET     = 350
FIRST_BCR     = 30
SPACING       = 40
ERROR_WINDOW  = 32
TAIL          = 8
OFFSET_LEAD   = 20
FLAG_ADDED    = 1 << 16


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
def ecal_words(rng: np.random.Generator) -> List[int]:
    """Eight ECAL maxima with address bit 5 clear and random flags and unused bits.

    Bits 31:25 stay clear, so that no payload word carries the marker.
    """
    ets = rng.integers(1, ECAL_ET_MAX + 1, size=hcal.BLOCKS)
    addresses = rng.integers(0, 32, size=hcal.BLOCKS)
    upper = rng.integers(0, 1 << 9, size=hcal.BLOCKS)
    return [int(et) | int(address) << 10 | int(bits) << 16
            for et, address, bits in zip(ets, addresses, upper)]


def match_tables(rng: np.random.Generator):
    """Four ECAL maxima routed to every quadrant, and dense match rows in two slots.

    Only the rows of ECAL address bit 5 clear are written, because the ECAL
    maxima never set it, which keeps the LUT writes to 128.
    """
    route = [[int(rng.integers(0, hcal.ECAL_MAXIMA)) for _ in range(hcal.SLOTS)]
             for _ in range(hcal.BLOCKS * hcal.QUADRANTS)]
    lut = [[0] * hcal.LUT_ROWS for _ in range(hcal.SLOTS)]
    for slot in MATCH_SLOTS:
        for address in range(64):
            bits = np.flatnonzero(rng.random(32) < MATCH_DENSITY)
            lut[slot][hcal.lut_row(address, 0)] = int(sum(1 << int(bit) for bit in bits))
    return route, lut


def combined(lanes: Sequence[Sequence[int]], ecal: Optional[Sequence[Sequence[int]]],
             bank: BankConfig) -> List[int]:
    """Maxima words of the HCAL lanes of one crossing with the ECAL lanes of another.

    ``ecal`` None gives the HCAL maxima without any ECAL maximum.
    """
    mixed = [list(words) for words in lanes]
    for lane in ECAL_LANES:
        mixed[lane] = list(ecal[lane]) if ecal is not None else [0] * hcal.BLOCKS
    return cluster.crossing_result(mixed, bank).max_words


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
@dataclass
class Aim:
    """A BCR whose restart acts in ``effect``, in timer ``phase``, and loads BX ID ``bx``,
    ``back`` below the one in progress before it."""

    effect: int
    phase: int
    back: int
    bx: int


class RepeatRun(PhaseMoveRun):
    """HCAL traffic with new ECAL maxima in every crossing, and BCRs aimed at a sent BX ID."""

    def __init__(self, dut, plan):
        super().__init__(dut, plan)
        self.aims: List[Aim] = []

    def payloads(self, crossing: int) -> List[List[int]]:
        if crossing not in self.images:
            towers = showers.shower_image(self.rng, showers=SHOWERS, max_energy=SHOWER_ET)
            lanes = showers.crossing_payloads(towers)
            for lane in ECAL_LANES:
                lanes[lane] = ecal_words(self.rng)
            self.images[crossing] = lanes
        return self.images[crossing]

    async def aim(self, effect: int, back: int):
        """BCR_OFFSET ``back`` below the BX ID in progress before ``effect``, and the BCR."""
        env = self.env
        await at_cycle(env, effect - OFFSET_LEAD - BCR_EFFECT)
        cut, _ = env.timeline.locate(effect - 1)
        _, phase = env.timeline.locate(effect)
        offset = (env.timeline.bx(cut) - back) % env.timeline.orbit
        await env.set_orbit(offset=offset)
        self.offset_writes.append((env.cycle, offset))
        assert env.cycle + 2 < effect - BCR_EFFECT, "BCR_OFFSET written too late"
        await self.restart_at(effect)
        self.aims.append(Aim(effect=effect, phase=phase, back=back, bx=offset))

    def banks(self) -> Dict[int, BankConfig]:
        return {0: BankConfig(), 1: self.bank()}


# ----------------------------------------------------------------------------
# Whole frames
# ----------------------------------------------------------------------------
def whole_maxima(run: RepeatRun, first: int, last: int,
                 degraded: int = 0) -> List[Tuple[int, List[int]]]:
    """Whole maxima frames with a good CRC and the given degraded bit, at any header cycle.

    ``first`` and ``last`` are model cycles, and the frames are returned by
    the cycle of their header. A frame cut short fails its CRC, so with the
    bit clear only frames that a receiving chip would take as clean are kept.
    """
    found = []
    for header in range(first, last - FRAME_WORDS):
        pins = run.pins[run.env_cycle(header)]
        if not (pins[5] >> OUT_MAXIMA) & 1 or not is_marker(pins[4] >> (32 * OUT_MAXIMA)):
            continue
        words, present = run.out_words(OUT_MAXIMA, header)
        parsed = parse_frame(words)
        if all(present) and parsed.ok and parsed.frame.degraded == degraded \
                and parsed.frame.ftype != FrameType.IDLE:
            found.append((run.env_cycle(header), words))
    return found


def judge_clean(found: Sequence[Tuple[int, List[int]]],
                model: Dict[int, Tuple[bool, List[int]]],
                sent: Dict[int, Optional[List[int]]]) -> List[str]:
    """Clean frames against the model's frame in their cycle and against their crossing as sent.

    ``model`` maps a header cycle to the model's degraded bit and words, and
    ``sent`` maps it to the frame that the crossing due there gives from the
    data as sent, or None when no crossing with the frame's BX ID is due.
    """
    errors = []
    for header, words in found:
        entry = model.get(header)
        if entry is None:
            errors.append(f"cycle {header}: clean frame where the model sends none")
        elif entry[0]:
            errors.append(f"cycle {header}: clean frame that the model flags degraded")
        elif words != entry[1]:
            errors.append(f"cycle {header}: {describe(words)} differs from the model's "
                          f"{describe(entry[1])}")
        expected = sent.get(header)
        if expected is None:
            errors.append(f"cycle {header}: no crossing sent with BX ID "
                          f"{parse_frame(words).frame.bx} is due here")
        elif words != expected:
            errors.append(f"cycle {header}: {describe(words)} differs from its crossing as sent, "
                          f"{describe(expected)}")
    return errors


def judge_flagged(found: Sequence[Tuple[int, List[int]]],
                  model: Dict[int, Tuple[bool, List[int]]]) -> List[str]:
    """Flagged frames against the model's flagged frame in their cycle."""
    errors = []
    for header, words in found:
        entry = model.get(header)
        if entry is None or not entry[0]:
            errors.append(f"cycle {header}: flagged frame where the model sends no flagged one")
        elif words != entry[1]:
            errors.append(f"cycle {header}: flagged {describe(words)} differs from the model's "
                          f"{describe(entry[1])}")
    return errors


def describe(words: Sequence[int]) -> str:
    frame = parse_frame(words).frame
    return f"BX {frame.bx} epoch {frame.epoch} ET {[word & 0x3FF for word in frame.payload]}"


@dataclass
class Twins:
    """Whole frames whose BX ID was sent by two crossings, and those a mix-up would change."""

    frames: int = 0
    other_ecal: int = 0
    no_ecal: int = 0
    bx_ids: List[int] = field(default_factory=list)
    headers: List[int] = field(default_factory=list)


def as_sent(run: RepeatRun, found, first_sent: int) -> Tuple[Dict[int, Optional[List[int]]],
                                                             Twins]:
    """Expected frame of every clean header from the bench timeline and the payloads sent.

    The crossing is the one whose maxima header is due in that cycle, which
    after a BCR is the crossing of the new timeline. A crossing of the old
    timeline with the same BX ID gives the mix-up that the frame must not show.
    """
    env, banks = run.env, run.banks()
    timeline = env.timeline
    expected: Dict[int, Optional[List[int]]] = {}
    twins = Twins()
    for header, words in found:
        frame = parse_frame(words).frame
        try:
            crossing = env.crossing_at(OutLane.MAXIMA, header)
        except ValueError:
            expected[header] = None
            continue
        bank = banks.get(frame.epoch)
        if crossing < first_sent or timeline.bx(crossing) != frame.bx or bank is None:
            expected[header] = None
            continue
        lanes = run.ideal(crossing, bank)
        payload = combined(lanes, lanes, bank)
        expected[header] = build_frame(frame.bx, bank.out_lane_id[OUT_MAXIMA], FrameType.MAXIMA,
                                       payload, 0, frame.epoch)

        # the other crossings sent with this BX ID
        others = [other for other in range(crossing - SPACING, crossing + SPACING)
                  if other != crossing and other in run.images
                  and timeline.bx(other) == frame.bx]
        if others:
            twins.frames += 1
            twins.bx_ids.append(frame.bx)
            twins.headers.append(header)
            twins.other_ecal += any(combined(lanes, run.ideal(other, bank), bank) != payload
                                    for other in others)
            twins.no_ecal += combined(lanes, None, bank) != payload
    return expected, twins


# ----------------------------------------------------------------------------
# Test body
# ----------------------------------------------------------------------------
async def repeated_bx(dut, name: str, release_phase: int, first: Tuple[int, int],
                      errors: Sequence[Tuple[int, int]]):
    """Senders on the timer from reset, a first BCR and BCR errors that each repeat a BX ID.

    ``first`` and every entry of ``errors`` give the timer phase in which the
    restart acts and how far below the BX ID in progress it restarts (0 for
    that crossing, 1 for the one before). Each BCR error comes
    SPACING crossings after the BCR before it.

    A restart in phase 0 keeps the frame phase, so the receivers stay locked
    and the first BCR is followed by whole crossings whose BX IDs were also
    sent before it. The first BCR moves the timeline, so they lie in its
    window and are flagged like those after a BCR error. A restart in any
    other phase costs every lane its lock, and the crossings up to the
    relock are degraded.
    """
    seed = seed_of(MODULE, name)
    plan = failover_plan(seed, mode=Mode.HCAL, failover_en=0)
    delay = delays_for(plan.latencies, plan.remap, 0, slack=1)
    plan.delay = Delay(delay.h_left, delay.h_down, delay.align, release_phase)
    plan.route, plan.hcal_lut = match_tables(np.random.default_rng(seed))
    run = RepeatRun(dut, plan)
    origin, now = await run.start_from_reset()
    env = run.env
    first_sent = now + 2
    sent_from = env.timeline.start(first_sent)

    # first BCR, then the BCR errors
    phase, back = first
    effect = origin + PHASES * (now + FIRST_BCR) + phase
    await run.aim(effect, back)
    for phase, back in errors:
        effect += PHASES * SPACING + phase
        await run.aim(effect, back)
    await env.until(effect + PHASES * (ERROR_WINDOW + plan.delay.align + TAIL))
    await run.finish()
    run.run_model()

    timeline = run.result.timeline
    assert len(timeline.jumps) == 1 + len(errors), timeline.jumps
    assert len(timeline.bcr_errors) == len(errors), timeline.bcr_errors
    assert run.result.commit_cycles, "the commit to the HCAL bank never fired"

    # every frame against the model outside the windows that a restart may cut
    run.skip_windows = [restart_skip(timeline, pulse) for pulse in timeline.jumps]
    problems = run.compare(since=run.model_cycle(sent_from))
    problems += run.check_counters()
    problems += restart_flags(run, timeline.jumps)

    # every clean maxima frame, inside the windows too, against the model and as sent
    last = len(timeline.phase)
    found = whole_maxima(run, run.model_cycle(sent_from), last)
    model = {run.env_cycle(frame.header_cycle): (frame.degraded, frame.words)
             for frame in run.result.frames[OUT_MAXIMA]}
    expected, twins = as_sent(run, found, first_sent)
    problems += judge_clean(found, model, expected)

    # flagged maxima frames that compare() reaches, the repeated BX IDs of each BCR among them
    flagged = [(header, words)
               for header, words in whole_maxima(run, run.model_cycle(sent_from), last, 1)
               if not any(begin <= run.model_cycle(header) < end
                          for begin, end in run.skip_windows)]
    _, flagged_twins = as_sent(run, flagged, first_sent)
    problems += judge_flagged(flagged, model)
    first_twins = [header for header in flagged_twins.headers
                   if timeline.jumps[0] <= run.model_cycle(header) < timeline.jumps[1]]

    # after the window of every moving BCR, the first one included, the main point must read
    # clean crossings again
    for pulse in timeline.jumps:
        starts = schedule_starts(timeline, pulse)
        after = [rel for rel in run.result.releases["main"]
                 if starts[ERROR_WINDOW] <= rel.check_cycle < starts[ERROR_WINDOW + TAIL // 2]]
        if not after or any(rel.degraded for rel in after):
            problems.append(f"BCR in model cycle {pulse}: no clean crossing after its window")

    added = sum(1 for _, words in found for word in words[1:9] if word & FLAG_ADDED)
    aims = ", ".join(f"phase {aim.phase} back {aim.back} to BX {aim.bx}" for aim in run.aims)
    dut._log.info(f"release phase {release_phase}, ALIGN {plan.delay.align}, BCRs at {aims}")
    dut._log.info(f"{len(found)} clean maxima frames with {added} ECAL additions, "
                  f"{twins.frames} with a BX ID sent twice {twins.bx_ids}, {twins.other_ecal} "
                  f"of them changed by the other crossing's ECAL maxima and {twins.no_ecal} by "
                  f"none, frames compared per lane {run.compared}")
    dut._log.info(f"{len(flagged)} flagged maxima frames compared, {flagged_twins.frames} with "
                  f"a BX ID sent twice {flagged_twins.bx_ids}, {len(first_twins)} of them after "
                  f"the first BCR, {flagged_twins.other_ecal} changed by the other crossing's "
                  f"ECAL maxima")
    assert not problems, "\n".join(problems[:12])
    assert added, "no clean frame carries ECAL energy"
    if first[0] == 0:
        assert first_twins, "no flagged frame with a BX ID sent twice after the first BCR"
    assert twins.other_ecal == twins.frames, "a mix-up of the repeated BX ID would not show"
    assert flagged_twins.other_ecal == flagged_twins.frames, \
        "a mix-up of the repeated BX ID would not show in a flagged frame"


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
CUT_THEN_BEFORE = [(phase, phase % 2) for phase in range(PHASES)]
BEFORE_THEN_CUT = [(phase, 1 - phase % 2) for phase in range(PHASES)]


@cocotb.test()
async def release_phase_0(dut):
    """Release phase 0: a first BCR in phase 0 back onto the BX ID in progress, then BCR errors
    in phases 0 to 9."""
    await repeated_bx(dut, "release_phase_0", 0, (0, 0), CUT_THEN_BEFORE)


@cocotb.test()
async def release_phase_7(dut):
    """Release phase 7: a first BCR in phase 0, at schedule offset 3, back onto the BX ID before
    the one in progress, then BCR errors in phases 0 to 9."""
    await repeated_bx(dut, "release_phase_7", 7, (0, 1), BEFORE_THEN_CUT)


@cocotb.test()
async def release_phase_4(dut):
    """Release phase 4: a first BCR in phase 6 back onto the BX ID before the cut one, with the
    lanes relocking after it, then BCR errors in phases 0 to 9."""
    await repeated_bx(dut, "release_phase_4", 4, (6, 1), CUT_THEN_BEFORE)


# ----------------------------------------------------------------------------
# Probes of the clean-frame judge
# ----------------------------------------------------------------------------
def probe_case():
    """Two crossings sent with one BX ID, the clean frame of the second, and its bank."""
    rng = np.random.default_rng(seed_of(MODULE, "judge_probe"))
    route, lut = match_tables(rng)
    bank = BankConfig(chip_mode=Mode.HCAL, route=route, hcal_lut=lut,
                      lane_enable=sum(1 << lane for lane in range(22)))
    crossings = []
    for _ in range(2):
        lanes = showers.crossing_payloads(showers.shower_image(rng, showers=SHOWERS,
                                                               max_energy=SHOWER_ET))
        for lane in ECAL_LANES:
            lanes[lane] = ecal_words(rng)
        crossings.append(lanes)
    old, new = crossings

    def frame(payload, degraded=0):
        return build_frame(123, 5, FrameType.MAXIMA, payload, degraded, 1)

    right = frame(combined(new, new, bank))
    return old, new, bank, frame, right


def test_judge_passes_exact_frame():
    _, _, _, _, right = probe_case()
    assert judge_clean([(40, right)], {40: (False, right)}, {40: right}) == []


def test_judge_catches_perturbed_expected_frame():
    _, _, _, frame, right = probe_case()
    payload = list(right[1:9])
    payload[3] ^= 1
    perturbed = frame(payload)
    assert len(judge_clean([(40, right)], {40: (False, perturbed)}, {40: right})) == 1
    assert len(judge_clean([(40, right)], {40: (False, right)}, {40: perturbed})) == 1


def test_judge_catches_ecal_of_twin():
    old, new, bank, frame, right = probe_case()
    mixed = frame(combined(new, old, bank))
    assert mixed != right
    assert len(judge_clean([(40, mixed)], {40: (False, right)}, {40: right})) == 2


def test_judge_catches_missing_ecal():
    _, new, bank, frame, right = probe_case()
    bare = frame(combined(new, None, bank))
    assert bare != right
    assert len(judge_clean([(40, bare)], {40: (False, right)}, {40: right})) == 2


def test_judge_catches_frame_model_flags():
    _, _, _, frame, right = probe_case()
    flagged = frame(right[1:9], degraded=1)
    assert len(judge_clean([(40, right)], {40: (True, flagged)}, {40: right})) == 1
    assert len(judge_clean([(40, right)], {}, {40: right})) == 1
    assert len(judge_clean([(40, right)], {40: (False, right)}, {})) == 1


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = ["release_phase_0", "release_phase_7", "release_phase_4"]


@pytest.mark.parametrize("testcase", TESTS)
def test_hcal_repeated_bx(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

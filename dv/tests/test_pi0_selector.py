# ============================================================================
# test_pi0_selector.py : neutral-pion slots of the selector at the pins
# ============================================================================
from collections import Counter
from dataclasses import dataclass, replace
from typing import Callable, Dict, List, Optional, Sequence, Tuple

import cocotb
import numpy as np
import pytest

import sim
from model import frames, selector
from model.chip import OUT_CAND, OUT_MAXIMA
from model.config import BankConfig
from model.selector import ELECTRON, HADRON, PHOTON, Slot
from tb.cases import seed_of
from tb.commits import commit_in_turn
from test_lane_path import random_plan
from test_selector import SelectorPath, selector_bank, selector_crossings

MODULE        = "test_pi0_selector"
PION          = 3
ET_MAX        = 1023
ET_MASK       = 0x3FF
FLAG_PHOTON   = 1
FLAG_ELECTRON = 2
LEAD_BIT      = 26
PARTNER_LSB   = 27
POSITION_LSB  = 18
NUM_SOURCES   = selector.NUM_SOURCES
NUM_BLOCKS    = selector.NUM_BLOCKS
SLOT_WORDS    = selector.SLOT_WORDS
PAYLOAD_WORDS = frames.PAYLOAD_WORDS


# ----------------------------------------------------------------------------
# Source maxima
# ----------------------------------------------------------------------------
def maximum(et: int, address: int = 0, flags: int = 0, partner: Optional[int] = None,
            offsets: int = 0) -> int:
    """Maxima word, the lead of a pair when ``partner`` names a block."""
    word = et | address << 10 | flags << 16 | offsets << POSITION_LSB
    if partner is not None:
        word |= 1 << LEAD_BIT | partner << PARTNER_LSB
    return word


def background(rng, high: int = 200, zero: float = 0.3) -> List[List[int]]:
    """Untagged maxima with random ET, address, flags and offsets."""
    shape = (NUM_SOURCES, NUM_BLOCKS)
    et = rng.integers(0, high, size=shape)
    et[rng.random(shape) < zero] = 0
    words = (et | rng.integers(0, 64, size=shape) << 10 | rng.integers(0, 4, size=shape) << 16
             | rng.integers(0, 256, size=shape) << POSITION_LSB)
    return [[int(value) for value in lane] for lane in words]


def place_lead(rng, words, lane: int, block: int, et: int, partner: int,
               flags: Optional[int] = None):
    flags = int(rng.integers(0, 4)) if flags is None else flags
    words[lane][block] = maximum(et, int(rng.integers(0, 64)), flags, partner,
                                 int(rng.integers(0, 256)))


def place_partner(rng, words, lane: int, block: int, et: int, flags: int = FLAG_PHOTON):
    words[lane][block] = maximum(et, int(rng.integers(0, 64)), flags,
                                 offsets=int(rng.integers(0, 256)))


def place_pair(rng, words, lane: int, block: int, partner: int, lead_et: int, partner_et: int,
               flags: int = FLAG_PHOTON):
    """A lead and its partner in two blocks of one source, both photons unless told."""
    place_partner(rng, words, lane, partner, partner_et, flags)
    place_lead(rng, words, lane, block, lead_et, partner, flags)


def other_block(rng, block: int) -> int:
    return (block + int(rng.integers(1, NUM_BLOCKS))) % NUM_BLOCKS


# ----------------------------------------------------------------------------
# Selection worked out from the specification
# ----------------------------------------------------------------------------
@dataclass(frozen=True)
class Pick:
    """An eligible input of a slot, with the ET by which the slot ranks it."""

    value: int
    ptype: int
    lane: int
    block: int
    word: int

    @property
    def index(self) -> int:
        return NUM_BLOCKS * self.lane + self.block

    def candidate(self, bx: int) -> int:
        return frames.candidate_word(self.value, self.ptype, self.lane, self.block,
                                     self.word >> 10 & 0x3F, bx)


def pair_et(lane_words: Sequence[int], block: int) -> int:
    word = lane_words[block]
    partner = lane_words[word >> PARTNER_LSB & 0x7]
    return min(ET_MAX, (word & ET_MASK) + (partner & ET_MASK))


def ranking_et(lane_words: Sequence[int], block: int, hcal: bool, ptype: int) -> Optional[int]:
    """ET by which a slot of ``ptype`` ranks the input, None when the input is not of that type."""
    word = lane_words[block]
    if ptype == PION:
        if hcal or not word >> LEAD_BIT & 1:
            return None
        return pair_et(lane_words, block)
    flags = word >> 16 & 0x3
    if hcal:
        kind = HADRON
    elif flags & FLAG_ELECTRON:
        kind = ELECTRON
    elif flags & FLAG_PHOTON:
        kind = PHOTON
    else:
        kind = None
    return word & ET_MASK if kind == ptype else None


def ranked(sources: Sequence[Sequence[int]], source_kind: int, min_et: int,
           ptype: int) -> List[Pick]:
    """Eligible inputs of one slot in output order, before the COUNT cut."""
    found = []
    for lane in range(NUM_SOURCES):
        hcal = bool(source_kind >> lane & 1)
        for block in range(NUM_BLOCKS):
            value = ranking_et(sources[lane], block, hcal, ptype)
            if value is not None and value > min_et:
                found.append(Pick(value, ptype, lane, block, int(sources[lane][block])))
    return sorted(found, key=lambda pick: (-pick.value, pick.index))


def slot_payload(picks: Sequence[Pick], bx: int) -> List[int]:
    words = [pick.candidate(bx) for pick in picks]
    return words + [0] * (SLOT_WORDS - len(words))


def offset_payload(picks: Sequence[Pick]) -> int:
    return sum((pick.word >> POSITION_LSB & 0xFF) << (8 * place)
               for place, pick in enumerate(picks))


@dataclass
class Crossing:
    """One selector crossing as sent, with its bank and the selection worked out here."""

    number: int
    epoch: int
    bank: BankConfig
    sources: List[List[int]]
    eligible: List[List[Pick]]

    @property
    def picks(self) -> List[List[Pick]]:
        return [found[:count] for found, (_, _, count) in zip(self.eligible, self.bank.sel_slots)]

    def payloads(self, bx: int) -> Tuple[List[int], List[int]]:
        """Maxima and candidate lane payloads."""
        picks = self.picks
        maxima = slot_payload(picks[2], bx) + [offset_payload(slot) for slot in picks] + [0]
        return maxima, slot_payload(picks[0], bx) + slot_payload(picks[1], bx)

    def picked(self, slot: int) -> List[Tuple[int, int]]:
        return [(pick.lane, pick.block) for pick in self.picks[slot]]


def work_out(run: SelectorPath, crossing: int) -> Crossing:
    rel = run.release("main", crossing)
    sources = [list(lane) for lane in run.payloads(crossing)[:NUM_SOURCES]]
    eligible = [ranked(sources, rel.bank.source_kind, min_et, ptype)
                for min_et, ptype, _ in rel.bank.sel_slots]
    return Crossing(crossing, rel.epoch, rel.bank, sources, eligible)


# ----------------------------------------------------------------------------
# Run and checks
# ----------------------------------------------------------------------------
def _words(payload: Sequence[int]) -> str:
    return " ".join(f"{word:08x}" for word in payload)


async def run_banks(dut, plan, banks: Sequence[BankConfig], sources: Callable,
                    spans: Sequence[int] = ()) -> SelectorPath:
    run = SelectorPath(dut, plan, banks[:1], sources)
    await commit_in_turn(run, banks[1:], spans)
    return run


async def check_run(run: SelectorPath, least: int) -> List[Crossing]:
    """Every output frame against the model, and both selector frames of every selector
    crossing against the selection of this file."""
    await run.finish()
    run.run_model()
    errors = run.compare() + run.check_counters()
    model_differs, pins_differ, checked = [], [], []
    for number in selector_crossings(run):
        crossing = work_out(run, number)
        rel = run.release("main", number)
        if rel.degraded:
            errors.append(f"crossing {number} is degraded")
        want = crossing.payloads(rel.bx)
        model = tuple(run.frame(lane, number).words[1:1 + PAYLOAD_WORDS]
                      for lane in (OUT_MAXIMA, OUT_CAND))
        seen = run.seen_payloads(number)
        for found, name, problems in ((model, "model", model_differs),
                                      (seen, "pins", pins_differ)):
            if found != want:
                problems.append(f"crossing {number} epoch {crossing.epoch}: {name} maxima "
                                f"[{_words(found[0])}] candidates [{_words(found[1])}], "
                                f"worked out [{_words(want[0])}] [{_words(want[1])}]")
        checked.append(crossing)

    if model_differs:
        errors.append(f"the model differs from the selection worked out from the specification "
                      f"in {len(model_differs)} crossings: " + "; ".join(model_differs[:2]))
    if pins_differ:
        errors.append(f"the pins differ from the selection worked out from the specification "
                      f"in {len(pins_differ)} crossings: " + "; ".join(pins_differ[:2]))
    if len(checked) < least:
        errors.append(f"only {len(checked)} selector crossings checked, at least {least} planned")
    assert not errors, "\n".join(errors)
    run.dut._log.info("frames compared per output lane: %s, %d selector crossings worked out",
                      run.compared, len(checked))
    return checked


def by_epoch(checked: Sequence[Crossing]) -> Dict[int, List[Crossing]]:
    grouped: Dict[int, List[Crossing]] = {}
    for crossing in checked:
        grouped.setdefault(crossing.epoch, []).append(crossing)
    return grouped


def pion_slots(*slots: Tuple[int, int]) -> List[Slot]:
    """Type-3 slots from (MIN_ET, COUNT)."""
    return [Slot(min_et, PION, count) for min_et, count in slots]


# ----------------------------------------------------------------------------
# Consecutive crossings
# ----------------------------------------------------------------------------
@cocotb.test()
async def consecutive_crossings(dut):
    """Type-3 slots on consecutive crossings whose leads and partners change every crossing."""
    seed = seed_of(MODULE, "consecutive_crossings")
    plan = random_plan(seed, crossings=70)
    leading = {0: (2, 0, 3, 400, 250), 1: (9, 5, 1, 350, 420)}

    def sources(rng, crossing):
        words = background(rng, high=250)
        # the leading pair alternates, the other leads move at random and stay below it
        lane, block, partner, lead_et, partner_et = leading[crossing % 2]
        place_pair(rng, words, lane, block, partner, lead_et, partner_et)
        lanes = [other for other in range(NUM_SOURCES) if other not in (2, 9)]
        for other in rng.choice(lanes, size=5, replace=False):
            block = int(rng.integers(0, NUM_BLOCKS))
            place_pair(rng, words, int(other), block, other_block(rng, block),
                       int(rng.integers(150, 301)), int(rng.integers(100, 300)),
                       int(rng.integers(0, 4)))
        return words

    slots = [Slot(300, PION, 1), Slot(0, PION, 4), Slot(500, PION, 3)]
    run = await run_banks(dut, plan, [selector_bank(0, slots)], sources)
    checked = await check_run(run, least=50)

    # slot 0 holds the pair of 650 and the pair of 770 in turn
    leads = [crossing.picked(0) for crossing in checked]
    expected = [[leading[crossing.number % 2][:2]] for crossing in checked]
    assert leads == expected, f"slot 0 leads {leads[:6]}"
    changed = sum(1 for before, after in zip(checked, checked[1:])
                  if all(before.picked(slot) != after.picked(slot) for slot in range(3)))
    assert changed == len(checked) - 1, f"{changed} of {len(checked) - 1} steps change every slot"
    assert all(len(crossing.picks[1]) == SLOT_WORDS for crossing in checked)


# ----------------------------------------------------------------------------
# Pair ET
# ----------------------------------------------------------------------------
SATURATING_PAIRS = ((700, 700), (1023, 1023), (512, 511), (512, 512), (1023, 0), (1, 1023),
                    (900, 123), (800, 300))
BELOW_SATURATION = (600, 422)


@cocotb.test()
async def pair_et_saturation(dut):
    """Pair ETs at and past 1023 saturate, and 1022 stays below them."""
    seed = seed_of(MODULE, "pair_et_saturation")
    plan = random_plan(seed, crossings=50)

    def sources(rng, crossing):
        words = background(rng, high=300)
        # four pairs, a pair of 1022 among them in every other crossing
        chosen = [SATURATING_PAIRS[int(index)]
                  for index in rng.choice(len(SATURATING_PAIRS), size=4, replace=False)]
        if crossing % 2:
            chosen[int(rng.integers(0, 4))] = BELOW_SATURATION
        for lane, (lead_et, partner_et) in zip(rng.choice(NUM_SOURCES, size=4, replace=False),
                                               chosen):
            block = int(rng.integers(0, NUM_BLOCKS))
            place_pair(rng, words, int(lane), block, other_block(rng, block), lead_et,
                       partner_et)
        return words

    slots = [Slot(0, PION, 4), Slot(1021, PION, 4), Slot(1022, PION, 2)]
    run = await run_banks(dut, plan, [selector_bank(0, slots)], sources)
    checked = await check_run(run, least=30)

    saturated = Counter()
    for crossing in checked:
        for slot, picks in enumerate(crossing.picks):
            for pick in picks:
                lane_words = crossing.sources[pick.lane]
                total = (pick.word & ET_MASK) + (lane_words[pick.word >> PARTNER_LSB & 7] & ET_MASK)
                saturated[slot, "past" if total > ET_MAX else total] += 1
    dut._log.info("pair ETs selected per slot: %s", dict(saturated))
    assert all(saturated[slot, "past"] for slot in range(3)), saturated
    assert saturated[1, 1022] and saturated[2, ET_MAX], saturated


# ----------------------------------------------------------------------------
# Type-3 slots beside the other types
# ----------------------------------------------------------------------------
@cocotb.test()
async def pion_beside_photon_slots(dut):
    """A photon lead is selected by a type-3 slot and a photon slot in the same crossing."""
    seed = seed_of(MODULE, "pion_beside_photon_slots")
    plan = random_plan(seed, crossings=50)
    roles = {}

    def sources(rng, crossing):
        words = background(rng, high=300)
        lanes = [int(lane) for lane in rng.choice(NUM_SOURCES, size=4, replace=False)]
        leads = []
        for lane, flags, low, high in zip(lanes, (FLAG_PHOTON, FLAG_PHOTON, FLAG_ELECTRON, 0),
                                          (600, 600, 500, 400), (900, 900, 700, 600)):
            block = int(rng.integers(0, NUM_BLOCKS))
            place_pair(rng, words, lane, block, other_block(rng, block),
                       int(rng.integers(low, high)), int(rng.integers(200, 400)), flags)
            leads.append((lane, block))
        # flags 11 type the electron lead as an electron too
        words[lanes[2]][leads[2][1]] |= FLAG_PHOTON << 16
        roles[crossing] = leads
        return words

    slots = [Slot(100, PION, 4), Slot(100, PHOTON, 4), Slot(100, ELECTRON, 3)]
    run = await run_banks(dut, plan, [selector_bank(0, slots)], sources)
    checked = await check_run(run, least=30)

    for crossing in checked:
        photon_a, photon_b, electron, unflagged = roles[crossing.number]
        pions, photons, electrons = (set(crossing.picked(slot)) for slot in range(3))
        assert {photon_a, photon_b} <= pions & photons, f"crossing {crossing.number}"
        assert electron in pions & electrons and electron not in photons
        assert unflagged in pions and unflagged not in photons | electrons


# ----------------------------------------------------------------------------
# COUNT and ties
# ----------------------------------------------------------------------------
TIED_SPLITS = ((300, 200), (250, 250), (400, 100), (499, 1), (500, 0), (100, 400))


@cocotb.test()
async def counts_and_ties(dut):
    """COUNT 0 to 4 on type-3 slots, with pair ETs tied across the cut in input order."""
    seed = seed_of(MODULE, "counts_and_ties")
    plan = random_plan(seed, crossings=110)

    def sources(rng, crossing):
        words = background(rng, high=200)
        lanes = [int(lane) for lane in rng.choice(NUM_SOURCES, size=10, replace=False)]
        # six pairs of 500 made of different splits, one of them a word naming itself
        for lane, (lead_et, partner_et) in zip(lanes, TIED_SPLITS):
            block = int(rng.integers(0, NUM_BLOCKS))
            if lead_et == partner_et:
                place_lead(rng, words, lane, block, lead_et, block, FLAG_PHOTON)
            else:
                place_pair(rng, words, lane, block, other_block(rng, block), lead_et,
                           partner_et)
        # up to two pairs above the tie and two between 450 and 500
        above = int(rng.integers(0, 3))
        for position, lane in enumerate(lanes[6:]):
            block = int(rng.integers(0, NUM_BLOCKS))
            total = int(rng.integers(501, 900)) if position < above else int(rng.integers(451, 500))
            lead_et = int(rng.integers(total // 2, total))
            place_pair(rng, words, lane, block, other_block(rng, block), lead_et,
                       total - lead_et)
        return words

    banks = [selector_bank(0, pion_slots((0, 0), (0, 1), (0, 2))),
             selector_bank(0, pion_slots((0, 3), (0, 4)) + [Slot(0, PHOTON, 4)]),
             selector_bank(0, [Slot(450, PION, 4), Slot(0, ELECTRON, 2), Slot(0, PION, 4)])]
    run = await run_banks(dut, plan, banks, sources, spans=(35, 35))
    checked = await check_run(run, least=90)

    # ties at the cut: the last pick equals the first input left out
    cuts = Counter()
    for crossing in checked:
        for slot, (found, (_, ptype, count)) in enumerate(zip(crossing.eligible,
                                                              crossing.bank.sel_slots)):
            if ptype != PION:
                continue
            if count == 0:
                assert not crossing.picks[slot]
                cuts[0] += 1
            elif len(found) > count and found[count - 1].value == found[count].value:
                cuts[count] += 1
    dut._log.info("type-3 crossings per COUNT with a tie at the cut: %s", dict(cuts))
    assert all(cuts[count] for count in range(5)), cuts
    assert set(by_epoch(checked)) == {1, 2, 3}


# ----------------------------------------------------------------------------
# ET bits 7:4 in the candidate words
# ----------------------------------------------------------------------------
NIBBLE_PAIRS = ((200, 40), (400, 96), (700, 67), (1000, 13), (180, 60), (300, 0))
NIBBLE_ETS   = (0xF0, 0x1FF, 0x3F0, 0x2A5, 0x0D3)


@cocotb.test()
async def et_bits_7_to_4(dut):
    """Candidate ETs with bits 7:4 set, on the candidate and the maxima frame, compared in full."""
    seed = seed_of(MODULE, "et_bits_7_to_4")
    plan = random_plan(seed, crossings=80)

    def sources(rng, crossing):
        words = background(rng, high=16)
        lanes = [int(lane) for lane in rng.choice(NUM_SOURCES, size=11, replace=False)]
        for lane, (lead_et, partner_et) in zip(lanes, NIBBLE_PAIRS):
            block = int(rng.integers(0, NUM_BLOCKS))
            place_pair(rng, words, lane, block, other_block(rng, block), lead_et, partner_et,
                       int(rng.integers(0, 4)))
        for lane, et in zip(lanes[len(NIBBLE_PAIRS):], NIBBLE_ETS):
            place_partner(rng, words, lane, int(rng.integers(0, NUM_BLOCKS)), et)
        return words

    banks = [selector_bank(0, [Slot(0, PION, 4), Slot(20, PHOTON, 4), Slot(200, PHOTON, 4)]),
             selector_bank(0, [Slot(20, PHOTON, 4), Slot(300, PION, 4), Slot(0, PION, 4)])]
    run = await run_banks(dut, plan, banks, sources, spans=(35,))
    checked = await check_run(run, least=60)

    # every slot of both banks sends candidate words whose bits 29:26 are not zero
    for epoch, crossings in by_epoch(checked).items():
        for slot in range(3):
            nibbles = [pick.value >> 4 & 0xF for crossing in crossings
                       for pick in crossing.picks[slot]]
            assert nibbles and all(nibbles), f"epoch {epoch} slot {slot}: ET bits 7:4 {nibbles[:8]}"


# ----------------------------------------------------------------------------
# Several leads of one sender
# ----------------------------------------------------------------------------
@cocotb.test()
async def two_leads_per_sender(dut):
    """A sender tagging two or three leads in one crossing gives an input for each."""
    seed = seed_of(MODULE, "two_leads_per_sender")
    plan = random_plan(seed, crossings=60)
    mutual = {}

    def sources(rng, crossing):
        words = background(rng, high=150)
        shared, each_other, three = (int(lane) for lane in
                                     rng.choice(NUM_SOURCES, size=3, replace=False))
        blocks = [int(block) for block in rng.permutation(NUM_BLOCKS)]
        # two leads naming the same partner
        place_partner(rng, words, shared, blocks[0], int(rng.integers(100, 400)))
        for block in blocks[1:3]:
            place_lead(rng, words, shared, block, int(rng.integers(200, 600)), blocks[0])
        # two leads naming each other, so both have the same pair ET
        first, second = blocks[3:5]
        place_lead(rng, words, each_other, first, int(rng.integers(200, 500)), second)
        place_lead(rng, words, each_other, second, int(rng.integers(200, 500)), first)
        mutual[crossing] = [(each_other, min(first, second)), (each_other, max(first, second))]
        # three leads naming each other in a ring
        place_pair(rng, words, three, blocks[5], blocks[6], int(rng.integers(300, 700)),
                   int(rng.integers(100, 300)))
        place_lead(rng, words, three, blocks[7], int(rng.integers(300, 700)), blocks[5])
        place_lead(rng, words, three, blocks[6], int(rng.integers(100, 300)), blocks[7])
        return words

    slots = [Slot(0, PION, 4), Slot(400, PION, 4), Slot(0, PHOTON, 4)]
    run = await run_banks(dut, plan, [selector_bank(0, slots)], sources)
    checked = await check_run(run, least=40)

    shared_lane = mutual_both = 0
    for crossing in checked:
        lanes = Counter(lane for lane, _ in crossing.picked(0))
        shared_lane += any(count > 1 for count in lanes.values())
        mutual_both += all(lead in crossing.picked(0) for lead in mutual[crossing.number])
    dut._log.info("%d crossings with two picks from one sender, %d with both mutual leads",
                  shared_lane, mutual_both)
    assert shared_lane == len(checked) and mutual_both, (shared_lane, mutual_both)


# ----------------------------------------------------------------------------
# Partner words
# ----------------------------------------------------------------------------
PARTNER_CASES = ("names block 7", "lead in block 7", "block 7 names itself", "names itself",
                 "partner ET 0", "partner is a lead")


@cocotb.test()
async def partner_corners(dut):
    """Leads naming block 7, leads in block 7, partners of ET 0 and words naming their own block."""
    seed = seed_of(MODULE, "partner_corners")
    plan = random_plan(seed, crossings=70)
    cases = {}

    def sources(rng, crossing):
        words = background(rng, high=120)
        lanes = [int(lane) for lane in rng.choice(NUM_SOURCES, size=len(PARTNER_CASES),
                                                   replace=False)]
        placed = {}

        def lead_et():
            return int(rng.integers(150, 700))

        block = int(rng.integers(0, 7))
        place_pair(rng, words, lanes[0], block, 7, lead_et(), int(rng.integers(50, 400)))
        placed[lanes[0], block] = PARTNER_CASES[0]
        place_pair(rng, words, lanes[1], 7, int(rng.integers(0, 7)), lead_et(),
                   int(rng.integers(50, 400)))
        placed[lanes[1], 7] = PARTNER_CASES[1]
        place_lead(rng, words, lanes[2], 7, lead_et(), 7)
        placed[lanes[2], 7] = PARTNER_CASES[2]
        block = int(rng.integers(0, 7))
        place_lead(rng, words, lanes[3], block, lead_et(), block)
        placed[lanes[3], block] = PARTNER_CASES[3]
        # a partner word of ET 0 that still carries an address and flags
        block = int(rng.integers(0, NUM_BLOCKS))
        partner = other_block(rng, block)
        place_lead(rng, words, lanes[4], block, lead_et(), partner)
        words[lanes[4]][partner] = maximum(0, int(rng.integers(1, 64)), FLAG_PHOTON, offsets=0x5A)
        placed[lanes[4], block] = PARTNER_CASES[4]
        # the partner is a lead of its own, whose partner is not added to the first pair
        blocks = [int(b) for b in rng.choice(NUM_BLOCKS, size=3, replace=False)]
        place_partner(rng, words, lanes[5], blocks[2], int(rng.integers(300, 600)))
        place_lead(rng, words, lanes[5], blocks[1], int(rng.integers(50, 300)), blocks[2])
        place_lead(rng, words, lanes[5], blocks[0], lead_et(), blocks[1])
        placed[lanes[5], blocks[0]] = PARTNER_CASES[5]
        cases[crossing] = placed
        return words

    slots = [Slot(0, PION, 4), Slot(400, PION, 4), Slot(800, PION, 4)]
    run = await run_banks(dut, plan, [selector_bank(0, slots)], sources)
    checked = await check_run(run, least=50)

    selected = Counter()
    for crossing in checked:
        for slot in range(3):
            for lead in crossing.picked(slot):
                if lead in cases[crossing.number]:
                    selected[cases[crossing.number][lead]] += 1
    dut._log.info("selected leads per partner case: %s", dict(selected))
    assert all(selected[case] >= 5 for case in PARTNER_CASES), selected


@cocotb.test()
async def lead_of_et_zero(dut):
    """A lead whose own ET is 0 is ranked by its pair ET, and a pair ET of 0 is never eligible."""
    seed = seed_of(MODULE, "lead_of_et_zero")
    plan = random_plan(seed, crossings=40)

    def sources(rng, crossing):
        words = background(rng, high=100)
        lanes = [int(lane) for lane in rng.choice(NUM_SOURCES, size=3, replace=False)]
        block = int(rng.integers(0, NUM_BLOCKS))
        place_pair(rng, words, lanes[0], block, other_block(rng, block), 0,
                   int(rng.integers(200, 400)))
        block = int(rng.integers(0, NUM_BLOCKS))
        place_lead(rng, words, lanes[1], block, 0, block)
        block = int(rng.integers(0, NUM_BLOCKS))
        place_pair(rng, words, lanes[2], block, other_block(rng, block), 0, 0)
        return words

    slots = [Slot(0, PION, 4), Slot(150, PION, 4), Slot(0, PHOTON, 4)]
    run = await run_banks(dut, plan, [selector_bank(0, slots)], sources)
    checked = await check_run(run, least=20)
    assert all(len(crossing.picks[0]) == 1 and crossing.picks[0][0].word & ET_MASK == 0
               for crossing in checked)


# ----------------------------------------------------------------------------
# HCAL sources
# ----------------------------------------------------------------------------
@cocotb.test()
async def hcal_lanes_with_bit_26(dut):
    """Words of HCAL source lanes with bit 26 set are hadrons, never type-3 inputs."""
    seed = seed_of(MODULE, "hcal_lanes_with_bit_26")
    plan = random_plan(seed, crossings=70)
    kind = 0xA5C3

    def sources(rng, crossing):
        words = background(rng, high=200)
        for lane in range(NUM_SOURCES):
            block = int(rng.integers(0, NUM_BLOCKS))
            if kind >> lane & 1:
                place_pair(rng, words, lane, block, other_block(rng, block),
                           int(rng.integers(600, 1000)), int(rng.integers(300, 600)),
                           int(rng.integers(0, 4)))
            elif rng.random() < 0.5:
                place_pair(rng, words, lane, block, other_block(rng, block),
                           int(rng.integers(200, 400)), int(rng.integers(50, 200)))
        return words

    slots = [Slot(0, PION, 4), Slot(100, HADRON, 4), Slot(100, PION, 4)]
    banks = [selector_bank(kind, slots), selector_bank(~kind & 0xFFFF, slots)]
    run = await run_banks(dut, plan, banks, sources, spans=(30,))
    checked = await check_run(run, least=50)

    # the same tagged words are hadrons under one bank and pions under the other
    for crossing in checked:
        source_kind = crossing.bank.source_kind
        tagged = {(lane, block) for lane in range(NUM_SOURCES) if kind >> lane & 1
                  for block in range(NUM_BLOCKS)
                  if crossing.sources[lane][block] >> LEAD_BIT & 1}
        pions = set(crossing.picked(0)) | set(crossing.picked(2))
        hadrons = set(crossing.picked(1))
        if source_kind == kind:
            assert tagged & hadrons and not tagged & pions, f"crossing {crossing.number}"
        else:
            assert tagged & pions and not hadrons & tagged, f"crossing {crossing.number}"
    assert set(by_epoch(checked)) == {1, 2}


# ----------------------------------------------------------------------------
# MIN_ET
# ----------------------------------------------------------------------------
@cocotb.test()
async def min_et_at_pair_et(dut):
    """MIN_ET of a type-3 slot equal to a pair ET and one below it, near 600 and near 1023."""
    seed = seed_of(MODULE, "min_et_at_pair_et")
    plan = random_plan(seed, crossings=80)
    middle = ((300, 300), (450, 150), (500, 99), (301, 300), (280, 330))
    top = ((700, 700), (1000, 23), (1000, 22))

    def sources(rng, crossing):
        words = background(rng, high=250)
        pairs = middle if crossing % 2 == 0 else top
        lanes = rng.choice(NUM_SOURCES, size=len(pairs), replace=False)
        for lane, (lead_et, partner_et) in zip(lanes, pairs):
            block = int(rng.integers(0, NUM_BLOCKS))
            place_pair(rng, words, int(lane), block, other_block(rng, block), lead_et,
                       partner_et)
        return words

    banks = [selector_bank(0, pion_slots((600, 4), (599, 4), (1022, 4))),
             selector_bank(0, pion_slots((1023, 4), (1021, 4), (300, 4)))]
    run = await run_banks(dut, plan, banks, sources, spans=(40,))
    checked = await check_run(run, least=60)

    seen = set()
    for crossing in checked:
        values = [sorted(pick.value for pick in picks) for picks in crossing.picks]
        seen.add((crossing.epoch, crossing.number % 2, tuple(tuple(v) for v in values)))
    want = {(1, 0, ((601, 610), (600, 600, 601, 610), ())),
            (1, 1, ((1022, 1023, 1023), (1022, 1023, 1023), (1023, 1023))),
            (2, 0, ((), (), (600, 600, 601, 610))),
            (2, 1, ((), (1022, 1023, 1023), (1022, 1023, 1023)))}
    assert seen == want, f"pair ETs per slot {sorted(seen)}"


# ----------------------------------------------------------------------------
# Random crossings
# ----------------------------------------------------------------------------
def random_tagged(rng, crossing: int) -> List[List[int]]:
    """Random maxima with random tags, partners, flags, offsets and bits 31:30."""
    shape = (NUM_SOURCES, NUM_BLOCKS)
    style = crossing % 3
    et = rng.integers(0, ET_MAX + 1, size=shape) if style else rng.integers(0, 64, size=shape)
    et[rng.random(shape) < (0.8 if style == 2 else 0.2)] = 0
    tagged = (rng.random(shape) < rng.uniform(0.05, 0.5)).astype(np.int64)
    words = (et | rng.integers(0, 64, size=shape) << 10 | rng.integers(0, 4, size=shape) << 16
             | rng.integers(0, 256, size=shape) << POSITION_LSB | tagged << LEAD_BIT
             | rng.integers(0, NUM_BLOCKS, size=shape) << PARTNER_LSB
             | rng.integers(0, 4, size=shape) << 30)
    return [[int(value) for value in lane] for lane in words]


def random_bank(rng) -> BankConfig:
    slots = [Slot(int(rng.choice([0, int(rng.integers(0, 1024))])), int(rng.integers(0, 4)),
                  int(rng.integers(0, 5))) for _ in range(3)]
    return selector_bank(int(rng.integers(0, 1 << 16)), slots)


@cocotb.test()
async def random_tags(dut):
    """Random crossings of 16 sources with random tags and slot types 0 to 3 over six commits."""
    seed = seed_of(MODULE, "random_tags")
    rng = np.random.default_rng(seed)
    spans = (45, 45, 45, 45, 45)
    plan = random_plan(seed, crossings=sum(spans) + 60)
    banks = [random_bank(rng) for _ in range(len(spans) + 1)]
    # every bank has a type-3 slot, and the first two have one on each output lane
    banks[0] = replace(banks[0], sel_slots=[(0, PION, 4), banks[0].sel_slots[1], (200, PION, 3)])
    banks[1] = replace(banks[1], sel_slots=[banks[1].sel_slots[0], (500, PION, 4),
                                            (0, PION, 2)])
    for index, bank in enumerate(banks[2:], start=2):
        slots = list(bank.sel_slots)
        if not any(ptype == PION for _, ptype, _ in slots):
            slots[index % 3] = (slots[index % 3][0], PION, slots[index % 3][2])
        banks[index] = replace(bank, sel_slots=slots)
    run = await run_banks(dut, plan, banks, random_tagged, spans=spans)
    checked = await check_run(run, least=250)

    # every slot type and COUNT was used, and type-3 slots sent candidates
    used = {(ptype, count) for crossing in checked for _, ptype, count in crossing.bank.sel_slots}
    sent = Counter(pick.ptype for crossing in checked for picks in crossing.picks
                   for pick in picks)
    dut._log.info("slot types and counts %s, candidates sent per type %s", sorted(used),
                  dict(sent))
    assert {ptype for ptype, _ in used} == {0, 1, 2, 3} and sent[PION] > 100, (used, sent)
    assert set(by_epoch(checked)) == set(range(1, len(banks) + 1))


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [
    "consecutive_crossings",
    "pair_et_saturation",
    "pion_beside_photon_slots",
    "counts_and_ties",
    "et_bits_7_to_4",
    "two_leads_per_sender",
    "partner_corners",
    "lead_of_et_zero",
    "hcal_lanes_with_bit_26",
    "min_et_at_pair_et",
    "random_tags",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_pi0_selector(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

# ============================================================================
# test_hcal_model.py : cross-checks of the HCAL and failover models
# ============================================================================
import numpy as np
import pytest

from model import cluster, hcal, showers
from model.chip import ChipModel, place_frames
from model.config import BankConfig, SetupConfig
from model.frames import Mode
from model.lanepath import BCR_EFFECT, NUM_LANES, PHASES, Failover, build_frame, expected_types
from tb.cases import hcal_case_tables, seeds_of
from test_hcal import (case_image, directed_cases, hcal_bank, hcal_crossing, random_hcal_lanes,
                       random_tables)

SEEDS = seeds_of("test_hcal_model", "combination")


# ----------------------------------------------------------------------------
# HCAL combination
# ----------------------------------------------------------------------------
def array_combination(maxima, released, bank: BankConfig):
    """Same rule as a table lookup over all 8 blocks and 4 slots at once."""
    words = np.array([released[18 + lane][block] for lane in range(4) for block in range(8)],
                     dtype=np.int64)
    ecal_et, ecal_address = words & 0x3FF, (words >> 10) & 0x3F
    hcal_et = np.array([et for et, _ in maxima])
    address = np.array([a for _, a in maxima])
    quadrant = ((address >> 5) & 1) * 2 + ((address >> 2) & 1)

    best = np.zeros(8, dtype=np.int64)
    found = np.zeros(8, dtype=bool)
    bad = np.zeros(8, dtype=bool)
    for slot in range(4):
        entry = np.array([bank.route[4 * b + q][slot] for b, q in enumerate(quadrant)],
                         dtype=object)
        valid = np.array([e is not None for e in entry])
        index = np.array([e if e is not None else 0 for e in entry])
        row = (address << 1) | (ecal_address[index] >> 5)
        bits = np.array([bank.hcal_lut[slot][r] for r in row])
        parity = np.array([bank.hcal_parity_bad[slot][r] for r in row])
        looked = valid & (hcal_et > 0) & (ecal_et[index] > 0)
        hit = looked & ~parity & (((bits >> (ecal_address[index] & 0x1F)) & 1) == 1)
        bad |= looked & parity
        best = np.where(hit, np.maximum(best, ecal_et[index]), best)
        found |= hit
    et = np.where(found, np.minimum(hcal_et + best, 1023), hcal_et)
    return et, found.astype(int), bad


@pytest.mark.parametrize("seed", SEEDS)
def test_combination_matches_array_form(seed):
    rng = np.random.default_rng(seed)
    route, lut = random_tables(rng, empty=0.3, density=float(rng.uniform(0.05, 0.9)))
    parity = (rng.random((4, 128)) < 0.05).tolist()
    bank = BankConfig(chip_mode=Mode.HCAL, route=route, hcal_lut=lut, hcal_parity_bad=parity)
    towers = showers.shower_image(rng, showers=int(rng.integers(0, 12)))
    released = random_hcal_lanes(towers, rng)
    for lane in rng.choice(range(18, 22), size=int(rng.integers(0, 3)), replace=False):
        released[lane] = [0] * 8
    result = cluster.crossing_result(released, bank)
    maxima = [(word & 0x3FF, (word >> 10) & 0x3F) for word in
              cluster.crossing_result(released, BankConfig(chip_mode=Mode.HCAL)).max_words]

    et, flags, bad = array_combination(maxima, released, bank)
    seen = [(word & 0x3FF, (word >> 10) & 0x3F, (word >> 16) & 3) for word in result.max_words]
    want = [(int(et[b]), maxima[b][1], int(flags[b])) for b in range(8)]
    assert seen == want
    assert result.parity_error == bool(bad.any())


def test_directed_cases_by_hand():
    """Every directed case of the top-level test gives the outcome worked out by hand."""
    crossings = directed_cases()
    route, lut = hcal_case_tables("directed")
    bank = hcal_bank(route, lut)
    for cases in crossings:
        ecal = {index: value for case in cases for index, value in case.ecal.items()}
        result = cluster.crossing_result(hcal_crossing(case_image(cases), ecal), bank)
        for case in cases:
            word = result.max_words[case.block]
            assert (word & 0x3FF, word >> 10 & 0x3F, word >> 16 & 3) == \
                (case.et, case.address, case.flags), case.name


def test_empty_slot_is_not_index_zero():
    """The empty-slot case tells a valid bit apart from an index of 0."""
    crossings = directed_cases()
    route, lut = hcal_case_tables("directed")
    ignoring = [[entry if entry is not None else 0 for entry in words] for words in route]
    cases = crossings[0]
    ecal = {index: value for case in cases for index, value in case.ecal.items()}
    lanes = hcal_crossing(case_image(cases), ecal)
    right = cluster.crossing_result(lanes, hcal_bank(route, lut)).max_words
    wrong = cluster.crossing_result(lanes, hcal_bank(ignoring, lut)).max_words
    assert [b for b in range(8) if right[b] != wrong[b]] == [7]


# ----------------------------------------------------------------------------
# Failover cost
# ----------------------------------------------------------------------------
FAILED = 5
SPARE = 23
FIRST_BAD = 12
CROSSINGS = 30


def failover_degraded(move: int, standby: bool):
    """Main release crossings that are degraded when lane 5 dies at FIRST_BAD.

    The BCR comes in phase 7 of BX ID 0 and loads BX ID 1, so it changes
    nothing and starts no degraded window (section 5.1). Crossing ``c`` is BX ID
    ``c + 1``.
    """
    setup = SetupConfig(orbit_len=3564, bcr_offset=1, h_left=1, h_down=2, align=4,
                        release_phase=0)
    types = expected_types(Mode.ECAL)
    entries = []
    for crossing in range(CROSSINGS):
        start = PHASES * (crossing + 1)
        bx = crossing + 1
        for lane in range(NUM_LANES):
            if types[lane] is not None and not (lane == FAILED and crossing >= FIRST_BAD):
                entries.append((lane, start, build_frame(bx, lane, types[lane], [0] * 8), None))
        if crossing >= move:
            entries.append((SPARE, start, build_frame(bx, FAILED, types[FAILED], [0] * 8), None))
        elif standby:
            entries.append((SPARE, start, build_frame(bx, SPARE, 0, [0] * 8), None))
    cycles = PHASES * (CROSSINGS + setup.align + 3)
    words, valid = place_frames(cycles, entries)

    enable = sum(1 << lane for lane in range(NUM_LANES) if types[lane] is not None)
    bank = BankConfig(chip_mode=Mode.ECAL, lane_enable=enable, failover_en=1, spare_en=1)
    result = ChipModel(setup, {0: bank}).run(words, valid, bcr=[PHASES - BCR_EFFECT])
    assert not result.timeline.jumps
    degraded = [rel.bx - 1 for rel in result.releases["main"]
                if 3 <= rel.bx - 1 < CROSSINGS and rel.degraded]
    return degraded, result.failover.counts()


@pytest.mark.parametrize("move, standby, expected", [
    (FIRST_BAD, False, [12, 13]),
    (FIRST_BAD + 1, False, [12, 13, 14]),
    (FIRST_BAD, True, []),
    (FIRST_BAD + 1, True, [12]),
])
def test_failover_cost(move, standby, expected):
    """The costs that the specification derives: at most three crossings, never four."""
    degraded, counts = failover_degraded(move, standby)
    assert degraded == expected
    assert counts[FAILED] == 1 and sum(counts) == 1


def evaluate(failover: Failover, cycle: int, new_lane=None):
    """One evaluation of the main point as the release makes it. Returns what it saw."""
    seen = list(failover.begin("main", cycle))
    if new_lane is not None:
        failover.latched["main"][new_lane] = True
    failover.end("main", new_lane)
    return seen


def test_clear_against_evaluation():
    """A clear in an evaluation cycle keeps the latch that evaluation sets, and no other."""
    failover = Failover(clears=[25, 40, 50])
    evaluate(failover, 10, 3)
    assert evaluate(failover, 20)[3]

    # a clear between two evaluations
    assert not any(evaluate(failover, 30, 5))

    # a clear in the evaluation cycle: the old latch is seen, then cleared
    assert evaluate(failover, 40)[5]
    assert not any(evaluate(failover, 45))

    # a latch set in the clear's own evaluation stays set
    evaluate(failover, 50, 7)
    assert evaluate(failover, 60) == [lane == 7 for lane in range(NUM_LANES)]

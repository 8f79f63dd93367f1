# ============================================================================
# test_pi0_paths.py : pion tag through enable, erase, parity, HCAL
# ============================================================================
from collections import Counter
from dataclasses import replace
from typing import List, Tuple

import cocotb
import numpy as np
import pytest

import sim
from model import cluster, showers
from model.frames import Mode, OutLane
from tb.cases import seed_of
from test_cluster_path import check_frames, finish, random_lut, released
from test_hcal import ECAL_LANES, HcalPlan, hcal_bank, random_hcal_lanes, random_tables
from test_hcal import expected_results as hcal_expected_results
from test_hcal import sparse_tables
from test_pi0 import (ALT_LUT_WORD, BOTH, ELECTRON, ET_MASK, FIELDS_MASK, HALO_DELAY,
                      MASS_MAX, MIDDLE_MASS, NO_FLAG, NUM_BLOCKS, OPEN_WINDOW, PATTERN_FLAGS,
                      PHOTON, PHOTON_ALT, REGS, RULE_MIN_ET, SATURATED, TAG_LSB, TAG_MASK,
                      WINDOW_SCENES, WORKED_MASS, Placed, Scene, at, check_halo, check_tags,
                      execute, found_words, pi0_bank, require, run_scenes, scene_lanes,
                      seen_frames, spec_pair, tags_of)

MODULE   = "test_pi0_paths"
TAG_BITS = TAG_MASK << TAG_LSB


# ----------------------------------------------------------------------------
# ENABLE clear
# ----------------------------------------------------------------------------
@cocotb.test()
async def enable_clear(dut):
    """ENABLE clear tags nothing and leaves every other bit of both frames as it was."""
    window = (WORKED_MASS, MIDDLE_MASS)
    banks = [pi0_bank(0), pi0_bank(0, enable=0),
             pi0_bank(1, window), pi0_bank(1, window, enable=0)]
    outcome, plan, results, tally = await run_scenes(
        dut, "enable_clear", WINDOW_SCENES, banks, module=MODULE)
    require(tally, {1: ("tagged",), 2: ("pair not tagged",), 3: ("tagged", "pair not tagged"),
                    4: ("pair not tagged",)})

    # the frames of a cleared bank equal those of the same bank set, tag bits aside
    seen = {lane: seen_frames(outcome, lane, len(results))
            for lane in (OutLane.MAXIMA, OutLane.CANDIDATES)}
    problems, would_tag = [], 0
    for crossing, (epoch, bank, _, _) in enumerate(results):
        if bank.pi0_enable or not epoch:
            continue
        enabled = cluster.crossing_result(released(plan.lanes[crossing], bank, Mode.ECAL),
                                          replace(bank, pi0_enable=1))
        would_tag += any(tags_of(enabled.max_words))
        for lane, words in ((OutLane.MAXIMA, enabled.max_words),
                            (OutLane.CANDIDATES, enabled.unerased_words)):
            item = seen[lane].get(crossing)
            want = [word & ~TAG_BITS for word in words]
            if item is None or item.payload != want:
                problems.append(f"{lane.name} crossing {crossing}: "
                                f"{None if item is None else [hex(w) for w in item.payload]}, "
                                f"with ENABLE set and no tag {[hex(w) for w in want]}")
    assert not problems, f"{len(problems)} frames differ, first: {problems[0]}"
    assert would_tag, "no crossing under a cleared ENABLE would have been tagged"


# ----------------------------------------------------------------------------
# Erase
# ----------------------------------------------------------------------------
ERASE_SCENES = (
    Scene("every kind", (at(2, 600, ELECTRON), at(3, 500, BOTH), at(6, 700, NO_FLAG),
                         at(0, 400), at(5, 250)), (0, 5)),
    Scene("no flag between", (at(1, 500), at(4, 450, NO_FLAG), at(7, 300, NO_FLAG),
                              at(6, 200)), (1, 6)),
    Scene("no flag as partner", (at(0, 400), at(7, 300, NO_FLAG)), None),
    Scene("four photons", (at(6, 500), at(1, 400), at(3, 350), at(0, 200),
                           at(2, 800, NO_FLAG)), (6, 1)),
)


@cocotb.test()
async def erase(dut):
    """Erase keeps both photons, and the tag is in the maxima and unerased frames."""
    banks = [pi0_bank(0, min_et=RULE_MIN_ET, erase=1),
             pi0_bank(1, min_et=RULE_MIN_ET, erase=1)]
    outcome, _, results, tally = await run_scenes(
        dut, "erase", ERASE_SCENES, banks, module=MODULE)
    require(tally, {1: ("tagged", "no pair"), 2: ("tagged", "no pair")})

    # placed clusters at the pins: no-flag ones erased, the others kept
    seen = seen_frames(outcome, OutLane.MAXIMA, len(results))
    problems, erased = [], Counter()
    for crossing, (epoch, _, _, _) in enumerate(results):
        item = seen.get(crossing)
        if not epoch or item is None:
            continue
        scene = ERASE_SCENES[crossing % len(ERASE_SCENES)]
        for placed in scene.clusters:
            et = item.payload[placed.block] & ET_MASK
            want = 0 if placed.entry == NO_FLAG else placed.et
            if et != want:
                problems.append(f"crossing {crossing} block {placed.block}: ET {et}, not {want}")
            erased[epoch] += want == 0
    assert not problems, f"{len(problems)} maxima, first: {problems[0]}"
    assert erased[1] and erased[2], f"erased maxima per epoch {dict(erased)}"


# ----------------------------------------------------------------------------
# Parity error in the flag LUT
# ----------------------------------------------------------------------------
PARITY_SCENES = (
    Scene("spoiled partner", (at(0, 400), at(3, 300, PHOTON_ALT), at(6, 250)), (0, 3), (0, 6)),
    Scene("spoiled lead", (at(2, 500, PHOTON_ALT), at(5, 400), at(7, 200)), (2, 5), (5, 7)),
    Scene("spoiled, one photon left", (at(1, 400), at(4, 300, PHOTON_ALT)), (1, 4), None),
    Scene("no spoiled read", (at(0, 400), at(7, 250)), (0, 7), (0, 7)),
)


@cocotb.test()
async def parity_error(dut):
    """A photon whose flag read fails parity is no photon, and its crossing is degraded."""
    bad = [entry >> 4 == ALT_LUT_WORD for entry in range(256)]
    banks = [pi0_bank(0, pid_parity_bad=bad), pi0_bank(0), pi0_bank(1, pid_parity_bad=bad)]
    # the preshower carries no noise, so only PHOTON_ALT reads LUT word 8
    outcome, _, results, tally = await run_scenes(
        dut, "parity_error", PARITY_SCENES, banks, noise=0.0,
        parity_words={0: (ALT_LUT_WORD,), 2: (ALT_LUT_WORD,)}, module=MODULE)
    require(tally, {1: ("tagged", "no pair"), 2: ("tagged",), 3: ("tagged", "no pair")})

    # degraded exactly where a bad entry is read
    seen = {lane: seen_frames(outcome, lane, len(results))
            for lane in (OutLane.MAXIMA, OutLane.CANDIDATES)}
    problems, spoiled, first = [], Counter(), None
    for crossing, (epoch, bank, _, degraded) in enumerate(results):
        if not epoch:
            continue
        scene = PARITY_SCENES[crossing % len(PARITY_SCENES)]
        want = bank.pid_parity_bad[PHOTON_ALT] and any(
            placed.entry == PHOTON_ALT for placed in scene.clusters)
        if want and first is None:
            first = epoch
        spoiled[epoch] += want
        if degraded != want:
            problems.append(f"model crossing {crossing}: degraded {degraded}, not {want}")
        for lane, received in seen.items():
            item = received.get(crossing)
            if item is not None and item.frame.degraded != want:
                problems.append(f"{lane.name} crossing {crossing}: degraded "
                                f"{item.frame.degraded}, not {want}")
    assert not problems, f"{len(problems)} degraded bits, first: {problems[0]}"
    assert spoiled[1] and spoiled[3] and not spoiled[2], f"spoiled reads {dict(spoiled)}"

    # PARITY_STATUS keeps the first error, a PID read of the bank of epoch 1
    status = await outcome.env.read(REGS.REG_PARITY_STATUS)
    want = (REGS.PARITY_STATUS_VALID_MASK | (first & 1) << REGS.PARITY_STATUS_BANK_SHIFT
            | PHOTON_ALT << REGS.PARITY_STATUS_ADDR_SHIFT)
    assert status == want, f"PARITY_STATUS {status:#010x}, expected {want:#010x}"


# ----------------------------------------------------------------------------
# HCAL mode
# ----------------------------------------------------------------------------
def hcal_pion_lanes(towers, rng) -> List[List[int]]:
    """ECAL maxima whose bits 29:26 are never zero, which the combiner must ignore."""
    lanes = random_hcal_lanes(towers, rng)
    for lane in ECAL_LANES:
        lanes[lane] = [word & ~TAG_BITS | int(rng.integers(1, 16)) << TAG_LSB
                       for word in lanes[lane]]
    return lanes


@cocotb.test()
async def hcal_mode(dut):
    """HCAL maxima send bits 29:26 as zero, with and without ECAL energy, PI0 enabled."""
    rng = np.random.default_rng(seed_of(MODULE, "hcal_mode"))
    lanes = [hcal_pion_lanes(showers.shower_image(rng, showers=12), rng) for _ in range(220)]
    route_a, lut_a = random_tables(rng, empty=0.1, density=0.6)
    route_b, lut_b = sparse_tables(rng, rows=64)
    pion = dict(pi0_enable=1, pi0_min_et=0, pi0_mass_lo=OPEN_WINDOW[0], pi0_mass_hi=MASS_MAX)
    banks = [replace(hcal_bank(route_a, lut_a), **pion),
             replace(hcal_bank(route_b, lut_b, cluster3=1, fraction=16), **pion)]
    plan = HcalPlan(Mode.HCAL, banks, lanes, delay=HALO_DELAY, commit_gap=10)
    outcome = await execute(dut, plan, tables=True)
    results = hcal_expected_results(plan, outcome)
    check_frames(outcome, results)
    check_halo(outcome, plan, results)
    tally = check_tags(outcome, results)
    finish(outcome)

    # blocks with ECAL energy carry flags 01, so the ECAL rule would have paired them
    cases = Counter()
    for epoch, _, result, _ in results:
        if not epoch:
            continue
        words = [word & FIELDS_MASK for word in result.max_words]
        cases[(epoch, "with ECAL energy")] += sum(1 for word in words if word >> 16 & 1)
        cases[(epoch, "alone")] += sum(1 for word in words if word & ET_MASK
                                       and not word >> 16 & 3)
        cases[(epoch, "photon-like pair")] += spec_pair(words, 0) is not None
    dut._log.info("%s, %s", dict(tally), dict(cases))
    require(cases, {epoch: ("with ECAL energy", "alone", "photon-like pair") for epoch in (1, 2)})


# ----------------------------------------------------------------------------
# Random crossings
# ----------------------------------------------------------------------------
RANDOM_CROSSINGS = 300
RANDOM_GAP       = 45


def random_clusters(rng) -> Tuple[Placed, ...]:
    """Up to six clusters in separate blocks, mostly photons, some of equal ET."""
    count = int(rng.choice([0, 1, 2, 2, 3, 3, 4, 4, 5, 6]))
    clusters: List[Placed] = []
    for block in rng.choice(NUM_BLOCKS, size=count, replace=False):
        column = 8 * (int(block) % 2) + int(rng.integers(1, 7))
        row = 8 * (int(block) // 2) + int(rng.integers(1, 7))
        if clusters and rng.random() < 0.15:
            et = clusters[-1].et
        elif rng.random() < 0.05:
            et = SATURATED
        else:
            et = int(rng.integers(60, 1017))
        entry = int(rng.choice([PHOTON] * 5 + [ELECTRON, BOTH, NO_FLAG]))
        clusters.append(Placed(column, row, et, entry))
    return tuple(clusters)


def quantile(values: List[int], share: float) -> int:
    return int(sorted(values)[min(len(values) - 1, int(share * len(values)))])


@cocotb.test()
async def random_crossings(dut):
    """Several photons per crossing under random settings and windows, LO > HI among them."""
    rng = np.random.default_rng(seed_of(MODULE, "random_crossings"))
    lanes = [scene_lanes(random_clusters(rng), rng, noise=0.08,
                         extra_showers=int(rng.integers(0, 4))) for _ in range(RANDOM_CROSSINGS)]
    lut = random_lut(rng, empty=0.7)
    for entry, flags in PATTERN_FLAGS.items():
        lut[entry] = flags
    settings = [dict(cluster3=0, polarity=0, min_et=0),
                dict(cluster3=1, polarity=1, erase=1, min_et=int(rng.integers(50, 200))),
                dict(cluster3=0, polarity=0, erase=1, min_et=int(rng.integers(50, 200))),
                dict(cluster3=1, polarity=0, min_et=int(rng.integers(0, 150))),
                dict(cluster3=0, polarity=1, min_et=int(rng.integers(100, 300)))]
    banks = [pi0_bank(pid_lut=lut, **setting) for setting in settings]

    # one crossing comes back every 15 crossings, so that the one-value window meets it
    narrow = banks[2]
    repeated = next(index for index, crossing in enumerate(lanes)
                    if spec_pair(found_words(crossing, narrow), narrow.pi0_min_et))
    for index in range(7, len(lanes), 15):
        lanes[index] = lanes[repeated]
    narrow_mass = spec_pair(found_words(lanes[repeated], narrow), narrow.pi0_min_et)[2]

    # windows from the masses that each bank finds in the stimulus
    windows = []
    for index, bank in enumerate(banks):
        masses = [pair[2] for pair in (spec_pair(found_words(crossing, bank), bank.pi0_min_et)
                                       for crossing in lanes) if pair is not None]
        assert len(masses) > 50, f"bank {index}: only {len(masses)} crossings with two photons"
        windows.append([OPEN_WINDOW,
                        (quantile(masses, 0.2), quantile(masses, 0.7)),
                        (narrow_mass, narrow_mass),
                        (quantile(masses, 0.6), quantile(masses, 0.4)),
                        (quantile(masses, 0.3), MASS_MAX)][index])
    banks = [replace(bank, pi0_mass_lo=low, pi0_mass_hi=high)
             for bank, (low, high) in zip(banks, windows)]
    dut._log.info("windows %s", windows)

    outcome, _, results, tally = await run_scenes(dut, "random_crossings", [], banks,
                                                  lanes=lanes, gap=RANDOM_GAP)
    require(tally, {1: ("tagged",), 2: ("tagged", "pair not tagged"),
                    3: ("tagged", "pair not tagged"), 4: ("pair not tagged",),
                    5: ("tagged", "pair not tagged")})

    # the stimulus must hold crowded crossings and equal leading ETs
    crowded = ties = 0
    for epoch, bank, result, _ in results:
        if not epoch:
            continue
        words = [word & FIELDS_MASK for word in result.unerased_words]
        photons = sorted((words[block] & ET_MASK for block in range(NUM_BLOCKS)
                          if words[block] >> 16 & 3 == 1
                          and words[block] & ET_MASK > bank.pi0_min_et), reverse=True)
        crowded += len(photons) >= 3
        ties += len(photons) >= 2 and photons[0] == photons[1]
    dut._log.info("%d crossings with three or more photons, %d with equal leading ETs",
                  crowded, ties)
    assert crowded >= 20 and ties >= 1, f"{crowded} crowded crossings, {ties} ties"


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [
    "enable_clear",
    "erase",
    "parity_error",
    "hcal_mode",
    "random_crossings",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_pi0_paths(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

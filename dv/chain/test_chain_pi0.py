# ============================================================================
# test_chain_pi0.py : neutral pions along the chain
# ============================================================================
from __future__ import annotations

from collections import Counter
from dataclasses import replace
from typing import Dict, List

import cocotb
import numpy as np
import pytest

import sim
from chain_bench import ECAL_CHIPS, ORIGIN, Plan, Scene
from chain_expect import (MASS_MAX, PHOTON, PION, PionWindow, chip_views, chosen, ecal_results,
                          hcal_maxima, offset_words, pion_pair, preshower_flags, selection,
                          selector_inputs)
from model.frames import FrameType, OutLane
from tb.cases import seed_of
from test_chain import (ZERO_INITIAL_STATE, background, chain_banks, check_frame,
                        check_relayed_maxima, finish, hcal_showers, place_shower, run_chain)

PHOTON_LUT   = [1 if entry & 0xF else 0 for entry in range(256)]
SCENES       = 24
BLOCK_SIDE   = 8
SEL_SLOTS    = [(0, PION, 4), (20, PHOTON, 4), (300, PION, 2)]
ET_SATURATED = 1023

# PI0_CTRL.MIN_ET and window per chip, D's lower bound set from the scenes
WINDOWS = {
    "a": PionWindow(0, 0, MASS_MAX),
    "b": PionWindow(100, 1_000_000, 30_000_000),
    "c": PionWindow(150, 500_000, 60_000_000),
    "d": PionWindow(100, 0, MASS_MAX),
}


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
def block_center(rng, chip: str, block: int) -> tuple:
    """Global tower two to five towers inside a block, so a shower stays in its block."""
    column, row = ORIGIN[chip]
    column += BLOCK_SIDE * (block % 2) + int(rng.integers(2, 6))
    row += BLOCK_SIDE * (block // 2) + int(rng.integers(2, 6))
    return column, row


def mark_preshower(scene: Scene, column: int, row: int):
    """Preshower bits on cells that every 2x2 cluster holding the center touches."""
    scene.preshower[row - 1:row + 1, column:column + 2] = 1


def pion_scene(rng, index: int) -> Scene:
    """Two photon showers in two blocks of every ECAL chip, and in every third scene a
    stronger shower without preshower bits beside them."""
    scene = Scene.empty()
    background(scene, rng)
    for chip in ECAL_CHIPS:
        blocks = [int(block) for block in rng.choice(8, size=3, replace=False)]
        saturated = chip == "a" and index % 4 == 1
        energies = (int(rng.integers(450, 500)) if saturated else int(rng.integers(200, 350)),
                    int(rng.integers(150, 300)))
        for block, energy in zip(blocks, energies):
            column, row = block_center(rng, chip, block)
            place_shower(scene, rng, column, row, energy)
            mark_preshower(scene, column, row)
        if index % 3 == 0:
            column, row = block_center(rng, chip, blocks[2])
            place_shower(scene, rng, column, row, int(rng.integers(300, 350)))
    hcal_showers(scene, rng, 2)
    return scene


def windows_for(scenes: List[Scene]) -> Dict[str, PionWindow]:
    """D's window starts at the median mass figure of its pairs, so it tags about half."""
    window = WINDOWS["d"]
    figures = []
    for scene in scenes:
        result = ecal_results(chip_views(scene, True), preshower_flags(scene), erase=True)["d"]
        pair = pion_pair(result.found, result.flags, window)
        if pair is not None:
            figures.append(pair[2])
    return {**WINDOWS, "d": replace(window, low=int(np.median(figures)))}


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def pions_on_ecal_chips(dut):
    """Photon pairs on all four ECAL chips with erase on, tagged in their windows, ranked by
    pair ET in type-3 slots of the selector beside a photon slot."""
    rng = np.random.default_rng(seed_of("test_chain_pi0", "pions_on_ecal_chips"))
    scenes = [pion_scene(rng, index) for index in range(SCENES)]
    windows = windows_for(scenes)

    banks = chain_banks(erase=1)
    for chip, window in windows.items():
        banks[chip] = replace(banks[chip], pid_lut=list(PHOTON_LUT), pi0_enable=1,
                              pi0_min_et=window.min_et, pi0_mass_lo=window.low,
                              pi0_mass_hi=window.high)
    # PI0_CTRL has no effect in HCAL mode
    banks["hcal"] = replace(banks["hcal"], pi0_enable=1, pi0_mass_hi=MASS_MAX)
    banks["sel"] = replace(banks["sel"], sel_slots=list(SEL_SLOTS))
    chain = await run_chain(dut, Plan(scenes, banks))

    sel, hcal_bank = chain.bank("sel"), chain.bank("hcal")
    results, tagged, cases = [], Counter(), Counter()
    for index, scene in enumerate(scenes):
        ecal = ecal_results(chip_views(scene, True), preshower_flags(scene), erase=True,
                            pions=windows)
        hcal = hcal_maxima(scene, {chip: ecal[chip].unerased for chip in ECAL_CHIPS},
                           hcal_bank.route, hcal_bank.hcal_lut)
        results.append(ecal)
        for chip in ECAL_CHIPS:
            check_frame(chain, chip, OutLane.CANDIDATES, index, FrameType.UNERASED,
                        ecal[chip].unerased, False)
            check_frame(chain, chip, OutLane.MAXIMA, index, FrameType.MAXIMA,
                        ecal[chip].maxima, False)
        check_frame(chain, "hcal", OutLane.MAXIMA, index, FrameType.MAXIMA, hcal, False)

        bx = chain.timeline.bx(chain.scene_crossing(index))
        inputs = selector_inputs(ecal, hcal)
        slots = selection(inputs, sel.source_kind, sel.sel_slots, bx)
        check_frame(chain, "sel", OutLane.CANDIDATES, index, FrameType.CANDIDATES,
                    slots[0] + slots[1], False)
        check_frame(chain, "sel", OutLane.MAXIMA, index, FrameType.CANDIDATES,
                    slots[2] + offset_words(inputs, sel.source_kind, sel.sel_slots), False)

        # what the crossing exercised
        for chip in ECAL_CHIPS:
            result = ecal[chip]
            if result.pion is None:
                continue
            tagged[chip] += 1
            lead = result.pion[0]
            if max(item.et for item in result.found) > result.found[lead].et:
                cases["stronger maximum without flags"] += 1
            if result.found[lead].et == ET_SATURATED:
                cases["saturated lead"] += 1
        picks = chosen(inputs, sel.source_kind, sel.sel_slots)
        if len({lane for _, _, lane, _, _, _ in picks[0]}) >= 3:
            cases["pions of three chips in one slot"] += 1
        photon_leads = {item[2:4] for item in picks[1]} & {item[2:4] for item in picks[0]}
        if photon_leads:
            cases["lead in the photon slot too"] += 1
        if any(item[0] == ET_SATURATED for item in picks[0]):
            cases["saturated pair ET"] += 1
    check_relayed_maxima(chain, results)

    dut._log.info("tagged crossings per chip %s, cases %s", dict(tagged), dict(cases))
    for chip in ("a", "b", "c"):
        if tagged[chip] < SCENES // 3:
            chain.report(f"chip {chip} tagged only {tagged[chip]} of {SCENES} crossings")
    if not 0 < tagged["d"] < SCENES:
        chain.report(f"chip d tagged {tagged['d']} of {SCENES} crossings, its window should "
                     f"take about half")
    for case in ("stronger maximum without flags", "saturated lead", "saturated pair ET",
                 "pions of three chips in one slot", "lead in the photon slot too"):
        if not cases[case]:
            chain.report(f"no crossing with a {case}")
    finish(chain)


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [
    "pions_on_ecal_chips",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_chain_pi0(testcase):
    sim.run("epc_chain", __file__, testcase=testcase, plusargs=ZERO_INITIAL_STATE)

# ============================================================================
# test_chain.py : boundary and chain tests over six chips
# ============================================================================
from __future__ import annotations

import time
from dataclasses import replace
from typing import Callable, Dict, List

import cocotb
import numpy as np
import pytest

import sim
from chain_bench import (ECAL_CHIPS, GLOBAL_COLUMNS, GLOBAL_ROWS, ORIGIN, SOURCE_LANE, Chain,
                   Plan, Scene, default_bank)
from chain_expect import (ELECTRON, HADRON, PHOTON, block_maxima, chip_views, cluster_et,
                    chosen, constant_flags, ecal_results, global_anchor, hcal_maxima, hcal_view,
                    offset_words, preshower_flags, selection, selector_inputs)
from model import showers
from model.frames import FrameType, OutLane
from tb.cases import seed_of
from tb.serializer import Fault

ECAL_FLAGS = {"a": 1, "b": 2, "c": 1, "d": 2}
SEL_SLOTS  = [(20, PHOTON, 4), (20, ELECTRON, 4), (10, HADRON, 4)]

Degraded = Callable[[str, int, int], bool]


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
def deposit(towers: np.ndarray, rng, column: int, row: int, energy: int):
    """Shower profile around (column, row) of any image, towers saturating at 255."""
    smear = rng.uniform(0.8, 1.2, size=showers.PROFILE.shape)
    for d_row in range(-1, 2):
        for d_column in range(-1, 2):
            x, y = column + d_column, row + d_row
            if 0 <= x < towers.shape[1] and 0 <= y < towers.shape[0]:
                share = showers.PROFILE[d_row + 1, d_column + 1] * smear[d_row + 1, d_column + 1]
                towers[y, x] = min(255, towers[y, x] + int(round(energy * share)))


def place_shower(scene: Scene, rng, column: int, row: int, energy: int):
    """Add a shower whose highest 2x2 cluster has no equal among its four."""
    for _ in range(50):
        trial = scene.ecal.copy()
        deposit(trial, rng, column, row, energy)
        sums = [int(trial[r:r + 2, c:c + 2].sum())
                for r in (row - 1, row) for c in (column - 1, column)
                if 0 <= r < GLOBAL_ROWS - 1 and 0 <= c < GLOBAL_COLUMNS - 1]
        if sums.count(max(sums)) == 1:
            scene.ecal[:] = trial
            return
    raise AssertionError(f"no shower at ({column}, {row}) with a single highest cluster")


def background(scene: Scene, rng):
    occupancy = rng.uniform(0.05, 0.10)
    occupied = rng.random(scene.ecal.shape) < occupancy
    scene.ecal[:] = np.where(occupied, rng.integers(1, 25, size=scene.ecal.shape), 0)
    scene.hcal[:] = showers.background(rng, rng.uniform(0.05, 0.10))


def random_preshower(scene: Scene, rng, occupancy: float = 0.2):
    scene.preshower[:] = rng.random(scene.preshower.shape) < occupancy
    scene.bipad[:] = rng.random(scene.bipad.shape) < occupancy


def hcal_showers(scene: Scene, rng, count: int = 3):
    for _ in range(count):
        deposit(scene.hcal, rng, int(rng.integers(0, 16)), int(rng.integers(0, 32)),
                int(rng.integers(40, 500)))


def chain_banks(**ecal_changes) -> Dict[str, object]:
    banks = {chip: default_bank(chip, pid_lut=[ECAL_FLAGS[chip]] * 256, **ecal_changes)
             for chip in ECAL_CHIPS}
    banks["hcal"] = default_bank("hcal")
    banks["sel"] = default_bank("sel", sel_slots=list(SEL_SLOTS))
    return banks


def disable_lanes(bank, *lanes):
    return replace(bank, lane_enable=bank.lane_enable & ~sum(1 << lane for lane in lanes))


# ----------------------------------------------------------------------------
# Run and checks
# ----------------------------------------------------------------------------
async def run_chain(dut, plan: Plan) -> Chain:
    chain = Chain(dut, plan, seed=cocotb.RANDOM_SEED)
    started = time.perf_counter()
    await chain.start()
    await chain.run()
    simulated = time.perf_counter()
    chain.run_models()
    compared = chain.compare_models()
    chain.check_lane_status()
    dut._log.info("%d cycles simulated in %.1f s, chip models run in %.1f s",
                  chain.cycle, simulated - started, time.perf_counter() - simulated)
    dut._log.info("frames compared with the model per chip: %s", compared)
    return chain


def chip_flags(index: int, scene: Scene):
    return constant_flags(ECAL_FLAGS)


def not_degraded(chip: str, out_lane: int, scene: int) -> bool:
    return False


def check_frame(chain: Chain, chip: str, out_lane: int, scene: int, ftype: int,
                payload: List[int], degraded: bool):
    crossing = chain.scene_crossing(scene)
    parsed = chain.out_frame(chip, out_lane, crossing)
    name = f"scene {scene} chip {chip} {OutLane(out_lane).name}"
    if parsed is None:
        chain.report(f"{name}: no frame at cycle {chain.header_cycle(chip, out_lane, crossing)}")
        return
    frame = parsed.frame
    seen = (parsed.ok, frame.bx, frame.ftype, frame.degraded, frame.payload)
    want = (True, chain.timeline.bx(crossing), ftype, int(degraded), payload)
    if seen != want:
        chain.report(f"{name} (ok, bx, type, degraded, payload): seen {brief(seen)}, "
                     f"expected {brief(want)}")


def brief(fields) -> str:
    *head, payload = fields
    return f"{tuple(head)} [{' '.join(f'{word:08x}' for word in payload)}]"


def check_chain(chain: Chain, views_of, flags_of, erase: bool = False,
                degraded: Degraded = not_degraded, selector: bool = True) -> list:
    """ECAL maxima, HCAL maxima and selector candidates against the placed showers."""
    bank = chain.bank("sel")
    hcal_bank = chain.bank("hcal")
    results = []
    for index, scene in enumerate(chain.plan.scenes):
        ecal = ecal_results(views_of(index, scene), flags_of(index, scene), erase)
        hcal = hcal_maxima(scene, {chip: ecal[chip].unerased for chip in ECAL_CHIPS},
                           hcal_bank.route, hcal_bank.hcal_lut)
        results.append(ecal)
        for chip in ECAL_CHIPS:
            check_frame(chain, chip, OutLane.CANDIDATES, index, FrameType.UNERASED,
                        ecal[chip].unerased, degraded(chip, OutLane.CANDIDATES, index))
            check_frame(chain, chip, OutLane.MAXIMA, index, FrameType.MAXIMA, ecal[chip].maxima,
                        degraded(chip, OutLane.MAXIMA, index))
        check_frame(chain, "hcal", OutLane.MAXIMA, index, FrameType.MAXIMA, hcal,
                    degraded("hcal", OutLane.MAXIMA, index))
        if not selector:
            continue

        bx = chain.timeline.bx(chain.scene_crossing(index))
        inputs = selector_inputs(ecal, hcal)
        slots = selection(inputs, bank.source_kind, bank.sel_slots, bx)
        offsets = offset_words(inputs, bank.source_kind, bank.sel_slots)
        check_frame(chain, "sel", OutLane.CANDIDATES, index, FrameType.CANDIDATES,
                    slots[0] + slots[1], degraded("sel", OutLane.CANDIDATES, index))
        check_frame(chain, "sel", OutLane.MAXIMA, index, FrameType.CANDIDATES,
                    slots[2] + offsets, degraded("sel", OutLane.MAXIMA, index))
    return results


def check_offset_cases(chain: Chain, results) -> None:
    """The offsets compared must include displaced maxima and full and partly full slots."""
    bank = chain.bank("sel")
    hcal_bank = chain.bank("hcal")
    displaced = full = partial = 0
    for index, ecal in enumerate(results):
        scene = chain.plan.scenes[index]
        hcal = hcal_maxima(scene, {chip: ecal[chip].unerased for chip in ECAL_CHIPS},
                           hcal_bank.route, hcal_bank.hcal_lut)
        words = [word for chip in ECAL_CHIPS for word in ecal[chip].maxima] + hcal
        displaced += sum(1 for word in words if word >> 18)
        for slot, items in enumerate(chosen(selector_inputs(ecal, hcal), bank.source_kind,
                                            bank.sel_slots)):
            if not any(item[5] for item in items):
                continue
            if len(items) == 4:
                full += 1
            else:
                partial += 1
    chain.dut._log.info("%d maxima with offsets, %d full and %d partly full slots with offsets",
                        displaced, full, partial)
    if not (displaced and full and partial):
        chain.report(f"offset cases missing: {displaced} displaced maxima, {full} full and "
                     f"{partial} partly full slots")


def finish(chain: Chain):
    errors = chain.errors
    assert not errors, f"{len(errors)} errors, first: {errors[0]}"


def candidates_sent(chain: Chain) -> int:
    """Nonzero candidate words at the selector pins over the stimulus crossings."""
    count = 0
    for index in range(len(chain.plan.scenes)):
        for out_lane in (OutLane.MAXIMA, OutLane.CANDIDATES):
            parsed = chain.out_frame("sel", out_lane, chain.scene_crossing(index))
            if parsed is not None:
                count += sum(1 for word in parsed.frame.payload if word)
    return count


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def boundary_showers(dut):
    """Showers across every chip boundary and on the four-chip corner, edges driven, with
    the offsets checked on every maxima frame and at the selector."""
    rng = np.random.default_rng(seed_of("test_chain", "boundary_showers"))
    scenes, placed = [], []
    for _ in range(20):
        scene = Scene.empty()
        # every shower has blocks of its own on every chip it touches
        centers = [(int(rng.integers(15, 17)), int(rng.integers(3, 21))),      # A|B
                   (int(rng.integers(15, 17)), int(rng.integers(42, 59))),     # C|D
                   (int(rng.integers(2, 6)), int(rng.integers(31, 33))),       # A|C
                   (int(rng.integers(26, 30)), int(rng.integers(31, 33))),     # B|D
                   (int(rng.integers(15, 17)), int(rng.integers(31, 33))),     # corner
                   (int(rng.integers(31, 33)), int(rng.integers(42, 55))),     # D|right edge
                   (int(rng.integers(26, 30)), int(rng.integers(63, 65)))]     # D|top edge
        energies = rng.choice(np.arange(100, 380), size=len(centers), replace=False)
        for (column, row), energy in zip(centers, energies):
            place_shower(scene, rng, column, row, int(energy))
        scenes.append(scene)
        placed.append(centers)

    # one to three hadrons inside HCAL blocks, drawn apart so the ECAL scenes stay as they were
    hadron_rng = np.random.default_rng(seed_of("test_chain", "boundary_showers") + 1)
    for scene in scenes:
        blocks = hadron_rng.choice(8, size=int(hadron_rng.integers(1, 4)), replace=False)
        for block in blocks:
            column = 8 * (block % 2) + int(hadron_rng.integers(2, 6))
            row = 8 * (block // 2) + int(hadron_rng.integers(2, 6))
            deposit(scene.hcal, hadron_rng, column, row, int(hadron_rng.integers(80, 400)))

    # the electron slot takes fewer than it could, the hadron slot gets fewer than it takes
    banks = chain_banks()
    banks["sel"] = replace(banks["sel"], sel_slots=[(20, PHOTON, 4), (20, ELECTRON, 3),
                                                    (10, HADRON, 4)])
    plan = Plan(scenes, banks)
    chain = await run_chain(dut, plan)
    results = check_chain(chain, lambda index, scene: chip_views(scene, True), chip_flags)
    check_offset_cases(chain, results)

    # a 2x2 cluster belongs to the chip holding its lower-left tower
    reported = 0
    for index, (scene, centers) in enumerate(zip(scenes, placed)):
        ecal = scene.ecal
        for column, row in centers:
            anchors = [(c, r) for r in (row - 1, row) for c in (column - 1, column)]
            sums = {(c, r): int(ecal[r:r + 2, c:c + 2].sum()) for c, r in anchors}
            peak = max(sums, key=sums.get)
            energy = min(sums[peak], 1023)
            if peak[0] > 31 or peak[1] > 63:
                continue
            hits = []
            for chip in ECAL_CHIPS:
                for item in results[index][chip].found:
                    anchor = global_anchor(chip, item)
                    near = abs(anchor[0] - peak[0]) <= 2 and abs(anchor[1] - peak[1]) <= 2
                    if near and item.et == energy:
                        hits.append((chip, anchor))
            owner = [chip for chip in ECAL_CHIPS
                     if 0 <= peak[0] - ORIGIN[chip][0] < 16 and 0 <= peak[1] - ORIGIN[chip][1] < 32]
            if hits != [(owner[0], peak)]:
                chain.report(f"scene {index} shower at {(column, row)}: full cluster ET {energy} "
                             f"at {peak} reported as {hits}, owner {owner}")
            reported += 1
    dut._log.info("%d boundary showers reported once", reported)
    assert reported >= 100, f"only {reported} showers checked"
    finish(chain)


@cocotb.test()
async def halo_disabled_at_split(dut):
    """Halo lanes off at a split between A|B and C|D: the edge clusters stop, never degraded."""
    rng = np.random.default_rng(seed_of("test_chain", "halo_disabled_at_split"))
    scenes = []
    for _ in range(16):
        scene = Scene.empty()
        background(scene, rng)
        for column, row in ((16, int(rng.integers(3, 28))), (16, int(rng.integers(35, 60))),
                            (16, 32), (int(rng.integers(3, 13)), 32)):
            place_shower(scene, rng, column, row, int(rng.integers(150, 400)))
        scene.ecal[:, 16] = np.maximum(scene.ecal[:, 16], rng.integers(60, 200, size=GLOBAL_ROWS))
        scene.ecal[64, :] = 0
        scene.ecal[:, 32] = 0
        scenes.append(scene)

    banks = chain_banks()
    for chip in ("a", "c"):
        banks[chip] = disable_lanes(banks[chip], 17)
    for chip, lanes in (("b", (17,)), ("c", (16,)), ("d", (16, 17))):
        banks[chip] = disable_lanes(banks[chip], *lanes)

    # B sends a degraded left halo into the switched-off lane of A
    errors = (4, 9)
    faults = {("b", 0, scene): [Fault.crc(word=2, bit=5)] for scene in errors}
    plan = Plan(scenes, banks, drive_edges=False, faults=faults)
    chain = await run_chain(dut, plan)

    def views(index, scene):
        zeroed = {"b": (0,)} if index in errors else {}
        return chip_views(scene, False, {"a": (17,), "c": (17,)}, zeroed)

    def degraded(chip, out_lane, index):
        return index in errors and chip in ("b", "hcal", "sel")

    check_chain(chain, views, chip_flags, degraded=degraded, selector=False)

    # B still sends its left halo, so the split is made by the lane enables alone
    for index in errors:
        parsed = chain.in_frame("a", 17, chain.scene_crossing(index))
        if parsed is None or not parsed.frame.degraded:
            chain.report(f"scene {index}: A lane 17 did not carry B's degraded halo")
    finish(chain)


@cocotb.test()
async def crc_error_two_chips_away(dut):
    """CRC errors on D's column 0 with a shower on the relayed corner reach the selector."""
    rng = np.random.default_rng(seed_of("test_chain", "crc_error_two_chips_away"))
    scenes = []
    for _ in range(14):
        scene = Scene.empty()
        background(scene, rng)
        place_shower(scene, rng, 16, 32, int(rng.integers(250, 400)))
        place_shower(scene, rng, int(rng.integers(3, 12)), int(rng.integers(3, 28)),
                     int(rng.integers(100, 300)))
        hcal_showers(scene, rng, 2)
        scenes.append(scene)

    errors = (3, 4, 10)
    faults = {("d", 0, scene): [Fault.crc(word=1, bit=0)] for scene in errors}
    chain = await run_chain(dut, Plan(scenes, chain_banks(), faults=faults))

    def views(index, scene):
        return chip_views(scene, True, zeroed={"d": (0,)} if index in errors else {})

    flagged = {("d", OutLane.MAXIMA), ("d", OutLane.CANDIDATES), ("d", OutLane.HALO_DOWN),
               ("d", OutLane.HALO_LEFT), ("c", OutLane.MAXIMA), ("c", OutLane.CANDIDATES),
               ("c", OutLane.HALO_DOWN), ("a", OutLane.MAXIMA), ("a", OutLane.CANDIDATES),
               ("b", OutLane.MAXIMA), ("b", OutLane.CANDIDATES), ("hcal", OutLane.MAXIMA),
               ("sel", OutLane.MAXIMA), ("sel", OutLane.CANDIDATES)}

    def degraded(chip, out_lane, index):
        return index in errors and (chip, out_lane) in flagged

    check_chain(chain, views, chip_flags, degraded=degraded)

    # halo frames along the relay, corner zeroed where the error was
    for index, scene in enumerate(scenes):
        crossing = chain.scene_crossing(index)
        hit = index in errors
        for chip, out_lane in (("d", OutLane.HALO_LEFT), ("c", OutLane.HALO_DOWN),
                               ("a", OutLane.HALO_DOWN), ("a", OutLane.HALO_LEFT),
                               ("b", OutLane.HALO_DOWN)):
            parsed = chain.out_frame(chip, out_lane, crossing)
            want = hit and (chip, out_lane) in flagged
            if parsed is None or parsed.frame.degraded != want:
                chain.report(f"scene {index} chip {chip} {OutLane(out_lane).name}: degraded "
                             f"{None if parsed is None else parsed.frame.degraded}, "
                             f"expected {int(want)}")
        corner = chain.out_frame("c", OutLane.HALO_DOWN, crossing)
        want = 0 if hit else int(scene.ecal[32, 16])
        if corner is None or corner.frame.payload[4] != want:
            chain.report(f"scene {index}: relayed corner "
                         f"{None if corner is None else corner.frame.payload[4]}, expected {want}")
    finish(chain)


@cocotb.test()
async def random_showers(dut):
    """Random showers over a 5 to 10 percent background, end to end to the candidates."""
    rng = np.random.default_rng(seed_of("test_chain", "random_showers"))
    scenes = []
    for _ in range(40):
        scene = Scene.empty()
        background(scene, rng)
        for _ in range(int(rng.integers(4, 14))):
            deposit(scene.ecal, rng, int(rng.integers(0, GLOBAL_COLUMNS)),
                               int(rng.integers(0, GLOBAL_ROWS)), int(rng.integers(20, 700)))
        random_preshower(scene, rng)
        hcal_showers(scene, rng, int(rng.integers(1, 5)))
        scenes.append(scene)

    chain = await run_chain(dut, Plan(scenes, chain_banks()))
    check_chain(chain, lambda index, scene: chip_views(scene, True), chip_flags)
    sent = candidates_sent(chain)
    dut._log.info("%d candidate words at the selector pins", sent)
    if not sent:
        chain.report("the selector sent no candidate")
    finish(chain)


@cocotb.test()
async def erase_keeps_hcal_input(dut):
    """With erase on, a hadronic ECAL cluster still reaches the HCAL chip unerased."""
    rng = np.random.default_rng(seed_of("test_chain", "erase_keeps_hcal_input"))
    # HCAL tower (c, r) sits behind ECAL towers (2c, 2r) to (2c + 1, 2r + 1)
    hadrons = ((5, 9), (12, 20), (3, 27))
    scenes = []
    for _ in range(10):
        scene = Scene.empty()
        for column, row in hadrons:
            place_shower(scene, rng, 2 * column + 1, 2 * row + 1, int(rng.integers(150, 350)))
            deposit(scene.hcal, rng, column, row, int(rng.integers(100, 400)))
        for _ in range(3):
            column, row = int(rng.integers(2, 30)), int(rng.integers(2, 62))
            place_shower(scene, rng, column, row, int(rng.integers(100, 350)))
            scene.preshower[row - 1:row + 1, column:column + 2] = 1
        scenes.append(scene)

    photon_lut = [1 if entry & 0xF else 0 for entry in range(256)]
    banks = chain_banks(erase=1)
    for chip in ECAL_CHIPS:
        banks[chip] = replace(banks[chip], pid_lut=list(photon_lut))
    route, match = hcal_routing(scenes, hadrons)
    banks["hcal"] = replace(banks["hcal"], route=route, hcal_lut=match)
    chain = await run_chain(dut, Plan(scenes, banks))

    results = check_chain(chain, lambda index, scene: chip_views(scene, True),
                          lambda index, scene: preshower_flags(scene), erase=True)
    check_relayed_maxima(chain, results)

    # the hadrons' HCAL maxima carry the ECAL energy that erase removed for the selector
    combined = 0
    for index in range(len(scenes)):
        parsed = chain.out_frame("hcal", OutLane.MAXIMA, chain.scene_crossing(index))
        if parsed is not None:
            combined += sum(1 for word in parsed.frame.payload if word >> 16 & 1)
    dut._log.info("%d HCAL maxima with ECAL energy added", combined)
    if combined < len(hadrons) * len(scenes) // 2:
        chain.report(f"only {combined} HCAL maxima with ECAL energy in {len(scenes)} crossings")
    finish(chain)


def ecal_block(column: int, row: int) -> tuple:
    """(chip, block) of the ECAL chip holding a global tower."""
    for chip in ECAL_CHIPS:
        left, bottom = ORIGIN[chip]
        if 0 <= column - left < 16 and 0 <= row - bottom < 32:
            return chip, 2 * ((row - bottom) // 8) + (column - left) // 8
    raise ValueError(f"tower ({column}, {row}) is outside the ECAL chips")


def hcal_routing(scenes, hadrons) -> tuple:
    """ROUTE and match LUT that join each hadron's HCAL block to the ECAL block in front.

    Every quadrant of the HCAL block is routed, in slot 0, to the ECAL block
    in front of the hadron. Only the rows that the expected maxima look up get
    match bits, so the LUT writes stay few.
    """
    route = [[None] * 4 for _ in range(32)]
    for column, row in hadrons:
        chip, block = ecal_block(2 * column + 1, 2 * row + 1)
        hcal_block = 2 * (row // 8) + column // 8
        for quadrant in range(4):
            route[4 * hcal_block + quadrant][0] = 8 * ECAL_CHIPS.index(chip) + block

    match = [[0] * 128 for _ in range(4)]
    for scene in scenes:
        ecal = ecal_results(chip_views(scene, True), preshower_flags(scene), erase=True)
        for hcal_block, item in enumerate(block_maxima(cluster_et(hcal_view(scene)))):
            quadrant = (item.address >> 5 & 1) << 1 | (item.address >> 2 & 1)
            index = route[4 * hcal_block + quadrant][0]
            if index is None:
                continue
            address = ecal[ECAL_CHIPS[index // 8]].unerased[index % 8] >> 10 & 0x3F
            match[0][item.address << 1 | address >> 5] |= 1 << (address & 0x1F)
    return route, match


def check_relayed_maxima(chain: Chain, results):
    """Erased maxima at the selector pins, unerased maxima at the HCAL chip pins."""
    erased = 0
    for index, ecal in enumerate(results):
        crossing = chain.scene_crossing(index)
        for chip in ECAL_CHIPS:
            erased += sum(1 for kept, found in zip(ecal[chip].maxima, ecal[chip].unerased)
                          if found & 0x3FF and not kept & 0x3FF)

            lane = 18 + SOURCE_LANE[chip]
            parsed = chain.in_frame("hcal", lane, crossing)
            seen = None if parsed is None else (parsed.ok, parsed.frame.lane_id,
                                                parsed.frame.ftype, parsed.frame.payload)
            want = (True, lane, FrameType.UNERASED, ecal[chip].unerased)
            if seen != want:
                chain.report(f"scene {index}: HCAL lane {lane} received {seen}, expected {want}")

            parsed = chain.in_frame("sel", SOURCE_LANE[chip], crossing)
            if parsed is None or parsed.frame.payload != ecal[chip].maxima:
                chain.report(f"scene {index}: selector lane {SOURCE_LANE[chip]} did not receive "
                             f"the erased maxima of chip {chip}")
    chain.dut._log.info("%d maxima erased for the selector and kept for the HCAL chip", erased)
    if erased < len(results):
        chain.report(f"only {erased} erased maxima in {len(results)} crossings")


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [
    "boundary_showers",
    "halo_disabled_at_split",
    "crc_error_two_chips_away",
    "random_showers",
    "erase_keeps_hcal_input",
]


# Each chip is a Verilator hierarchy block, whose clock input can show an
# edge at time zero from random initial state, before rst_n is driven. The
# chain therefore starts from zeroed state, and random initial state is left
# to the single-chip tests.
ZERO_INITIAL_STATE = ("+verilator+rand+reset+0",)


@pytest.mark.parametrize("testcase", TESTS)
def test_chain(testcase):
    sim.run("epc_chain", __file__, testcase=testcase, plusargs=ZERO_INITIAL_STATE)

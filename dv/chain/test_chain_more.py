# ============================================================================
# test_chain_more.py : chain tests of HCAL, 3x3, commits and faults
# ============================================================================
from __future__ import annotations

import time
from dataclasses import replace
from typing import Dict, List

import cocotb
import numpy as np
import pytest

import sim
from chain_bench import (CHIPS, ECAL_CHIPS, GLOBAL_COLUMNS, GLOBAL_ROWS, LINKS, MODE, ORBIT_LEN,
                         ORIGIN, SOURCE_LANE, Chain, Plan, Scene, changed_words)
from chain_expect import (HADRON, chip_views, constant_flags, ecal_results, hcal_maxima,
                          local_maxima, maxima_2x2, maxima_word, offset_words, preshower_flags,
                          selection, selector_inputs)
from model.chip import Commit
from model.config import BankConfig
from model.frames import FRAME_WORDS, Frame, FrameType, Mode, OutLane, input_type
from model.lanepath import SetupWrite
from tb.cases import seed_of
from tb.env import BCR_EFFECT, Delay
from test_chain import (ECAL_FLAGS, background, chain_banks, check_frame, deposit, ecal_block,
                        finish, hcal_showers, random_preshower, run_chain)

PHOTON_LUT = [1 if entry & 0xF else 0 for entry in range(256)]


# ----------------------------------------------------------------------------
# Shared checks
# ----------------------------------------------------------------------------
def expected_crossing(scene: Scene, banks: Dict[str, object], flags_rule, drive_edges=True):
    """ECAL results, HCAL maxima and selector slots of one crossing under the given banks."""
    finder = {chip: (lambda view, fraction=banks[chip].fraction: local_maxima(view, fraction))
              if banks[chip].cluster3 else maxima_2x2 for chip in ECAL_CHIPS}
    hcal_bank = banks["hcal"]
    hcal_finder = ((lambda view: local_maxima(view, hcal_bank.fraction))
                   if hcal_bank.cluster3 else maxima_2x2)
    views = chip_views(scene, drive_edges)
    by_erase = {erase: ecal_results(views, flags_rule, erase, finder)
                for erase in {banks[chip].erase for chip in ECAL_CHIPS}}
    ecal = {chip: by_erase[banks[chip].erase][chip] for chip in ECAL_CHIPS}
    hcal = hcal_maxima(scene, {chip: ecal[chip].unerased for chip in ECAL_CHIPS},
                       hcal_bank.route, hcal_bank.hcal_lut, hcal_finder)
    return ecal, hcal


def check_crossing(chain: Chain, crossing: int, scene: Scene, banks, flags_rule,
                   degraded: bool = False, epoch=None) -> List[int]:
    """Maxima, unerased maxima, HCAL maxima and candidates of one crossing at the pins."""
    ecal, hcal = expected_crossing(scene, banks, flags_rule)
    index = crossing - chain.plan.first
    for chip in ECAL_CHIPS:
        check_frame(chain, chip, OutLane.CANDIDATES, index, FrameType.UNERASED,
                    ecal[chip].unerased, degraded)
        check_frame(chain, chip, OutLane.MAXIMA, index, FrameType.MAXIMA, ecal[chip].maxima,
                    degraded)
    check_frame(chain, "hcal", OutLane.MAXIMA, index, FrameType.MAXIMA, hcal, degraded)
    sel = banks["sel"]
    inputs = selector_inputs(ecal, hcal)
    slots = selection(inputs, sel.source_kind, sel.sel_slots, chain.timeline.bx(crossing))
    check_frame(chain, "sel", OutLane.CANDIDATES, index, FrameType.CANDIDATES,
                slots[0] + slots[1], degraded)
    check_frame(chain, "sel", OutLane.MAXIMA, index, FrameType.CANDIDATES,
                slots[2] + offset_words(inputs, sel.source_kind, sel.sel_slots), degraded)
    return hcal


def out_flagged(chain: Chain, chip: str, out_lane: int, crossing: int) -> bool:
    """Degraded, or no frame of that crossing where it is due."""
    parsed = chain.out_frame(chip, out_lane, crossing)
    return parsed is None or bool(parsed.frame.degraded)


# ----------------------------------------------------------------------------
# Hadron shower across two ECAL chips
# ----------------------------------------------------------------------------
# HCAL tower of each hadron, the two ECAL sub-showers in front of it and the
# HCAL block that holds its maximum. An HCAL 2x2 cluster at HCAL column 7 or
# row 15 covers ECAL towers of both chips.
STRADDLES = (
    {"hcal": (7, 4), "ecal": ((14, 9), (17, 10)), "block": 0},      # A | B
    {"hcal": (3, 15), "ecal": ((6, 29), (5, 34)), "block": 2},      # A | C
    {"hcal": (12, 15), "ecal": ((25, 30), (26, 34)), "block": 3},   # B | D
    {"hcal": (7, 27), "ecal": ((14, 54), (18, 53)), "block": 6},    # C | D
)


def straddle_routing(scenes) -> tuple:
    """ROUTE of every quadrant of each straddle's HCAL block to the two ECAL blocks,
    and match bits for the ECAL maxima that the scenes put there.

    Every fourth scene leaves out the match of the higher ECAL maximum of each
    straddle, so the combination must take the lower one, unless another
    scene needs the same match bit.
    """
    route = [[None] * 4 for _ in range(32)]
    for straddle in STRADDLES:
        indices = []
        for column, row in straddle["ecal"]:
            chip, block = ecal_block(column, row)
            indices.append(8 * ECAL_CHIPS.index(chip) + block)
        for quadrant in range(4):
            route[4 * straddle["block"] + quadrant][:2] = indices

    match = [[0] * 128 for _ in range(4)]
    for index, scene in enumerate(scenes):
        ecal = ecal_results(chip_views(scene, True), constant_flags(ECAL_FLAGS))
        hcal = maxima_2x2(scene_hcal_view(scene))
        for straddle in STRADDLES:
            item = hcal_item(hcal, straddle)
            words = [ecal_word(ecal, route, item, slot) for slot in range(2)]
            higher = 0 if (words[0] & 0x3FF) >= (words[1] & 0x3FF) else 1
            for slot, word in enumerate(words):
                if index % 4 == 3 and slot == higher:
                    continue
                address = word >> 10 & 0x3F
                match[slot][item.address << 1 | address >> 5] |= 1 << (address & 0x1F)
    return route, match


def scene_hcal_view(scene: Scene) -> np.ndarray:
    view = scene.hcal.copy()
    view[32, :] = 0
    view[:, 16] = 0
    return view


def hcal_item(hcal, straddle):
    return hcal[straddle["block"]]


def match_bit(match, item, slot: int, word: int) -> bool:
    address = word >> 10 & 0x3F
    return bool(match[slot][item.address << 1 | address >> 5] >> (address & 0x1F) & 1)


def hcal_block_of(item) -> int:
    return 2 * (item.row // 8) + item.column // 8


def ecal_word(ecal, route, item, slot: int) -> int:
    quadrant = (item.address >> 5 & 1) << 1 | (item.address >> 2 & 1)
    index = route[4 * hcal_block_of(item) + quadrant][slot]
    return ecal[ECAL_CHIPS[index // 8]].unerased[index % 8]


@cocotb.test()
async def hadron_straddles_ecal_chips(dut):
    """Hadron showers across A|B, A|C, B|D and C|D, the HCAL maximum routed to both ECAL maxima."""
    rng = np.random.default_rng(seed_of("test_chain_more", "hadron_straddles_ecal_chips"))
    scenes = []
    for index in range(16):
        scene = Scene.empty()
        occupied = rng.random(scene.ecal.shape) < 0.05
        scene.ecal[:] = np.where(occupied, rng.integers(1, 8, size=scene.ecal.shape), 0)
        for straddle in STRADDLES:
            energies = rng.choice(np.arange(80, 300), size=2, replace=False)
            if index % 2:
                energies = energies[::-1]
            for (column, row), energy in zip(straddle["ecal"], energies):
                deposit(scene.ecal, rng, column, row, int(energy))
            deposit(scene.hcal, rng, *straddle["hcal"], int(rng.integers(60, 400)))
        scenes.append(scene)

    route, match = straddle_routing(scenes)
    banks = chain_banks()
    banks["hcal"] = replace(banks["hcal"], route=route, hcal_lut=match)
    chain = await run_chain(dut, Plan(scenes, banks))

    flags = constant_flags(ECAL_FLAGS)
    counts = {"both": 0, "lower": 0, "first side": 0, "second side": 0, "selected": 0}
    for index, scene in enumerate(scenes):
        crossing = chain.scene_crossing(index)
        hcal_words = check_crossing(chain, crossing, scene, banks, flags)
        ecal = ecal_results(chip_views(scene, True), flags)

        # ECAL maxima at the HCAL chip pins
        for chip in ECAL_CHIPS:
            lane = 18 + SOURCE_LANE[chip]
            parsed = chain.in_frame("hcal", lane, crossing)
            if parsed is None or parsed.frame.payload != ecal[chip].unerased:
                chain.report(f"scene {index}: HCAL lane {lane} did not receive the unerased "
                             f"maxima of chip {chip}")

        # each straddle adds the higher matching ECAL maximum of its two chips
        hcal = maxima_2x2(scene_hcal_view(scene))
        sel_words = chain.out_frame("sel", OutLane.MAXIMA, crossing)
        hadrons = [] if sel_words is None else sel_words.frame.payload[:4]
        fourth = sorted((word & 0x3FF for word in hcal_words), reverse=True)[3]
        for straddle in STRADDLES:
            item = hcal_item(hcal, straddle)
            words = [ecal_word(ecal, route, item, slot) for slot in range(2)]
            ets = [word & 0x3FF for word in words]
            matched = [et for slot, (et, word) in enumerate(zip(ets, words))
                       if match_bit(match, item, slot, word)]
            added = max(matched, default=0)
            want = maxima_word(min(item.et + added, 1023), item.address, 1, item.x, item.y)
            block = straddle["block"]
            if hcal_words[block] != want or min(ets) == 0 or not matched:
                chain.report(f"scene {index} straddle {straddle['hcal']}: expected HCAL word "
                             f"{want:#x} from ECAL {ets}, matched {matched}, model of the scene "
                             f"gives {hcal_words[block]:#x}")
                continue
            if len(matched) == 2:
                counts["both"] += 1
            elif added < max(ets):
                counts["lower"] += 1
            counts["first side" if added == ets[0] else "second side"] += 1

            # the combined ET reaches the selector as a hadron of lane 4
            if want & 0x3FF < fourth:
                continue
            address = SOURCE_LANE["hcal"] << 9 | block << 6 | item.address
            seen = [word for word in hadrons if (word >> 7) & 0x1FFF == address]
            if not seen or seen[0] >> 22 != want & 0x3FF or (seen[0] >> 20) & 3 != HADRON:
                chain.report(f"scene {index} straddle {straddle['hcal']}: hadron "
                             f"{want & 0x3FF} at {address:#x} not among the selector's "
                             f"{[hex(word) for word in hadrons]}")
            counts["selected"] += 1

    dut._log.info("straddles combined: %s", counts)
    least = {"both": 16, "lower": 4, "first side": 8, "second side": 8, "selected": 48}
    if any(counts[name] < value for name, value in least.items()):
        chain.report(f"straddle cases too few: {counts}")
    finish(chain)


# ----------------------------------------------------------------------------
# 3x3 clusters along the chain
# ----------------------------------------------------------------------------
FRACTIONS = {"a": 0, "b": 16, "c": 24, "d": 32, "hcal": 20}


@cocotb.test()
async def cluster3_along_chain(dut):
    """3x3 mode on every ECAL chip and the HCAL chip, with showers on every chip boundary."""
    rng = np.random.default_rng(seed_of("test_chain_more", "cluster3_along_chain"))
    scenes = []
    edges = []
    for _ in range(24):
        scene = Scene.empty()
        background(scene, rng)
        centers = [(16, int(rng.integers(3, 29))), (int(rng.integers(3, 13)), 32),
                   (int(rng.integers(15, 18)), int(rng.integers(35, 60))),
                   (int(rng.integers(3, 30)), int(rng.integers(30, 35))),
                   (int(rng.integers(1, 32)), int(rng.integers(1, 64)))]
        for column, row in centers:
            deposit(scene.ecal, rng, column, row, int(rng.integers(150, 600)))
        edges.append(centers[:2])
        scene.preshower[:] = rng.random(scene.preshower.shape) < 0.05
        hcal_showers(scene, rng, int(rng.integers(2, 5)))
        scenes.append(scene)

    banks = chain_banks()
    for chip in ECAL_CHIPS:
        banks[chip] = replace(banks[chip], cluster3=1, fraction=FRACTIONS[chip],
                              pid_lut=list(PHOTON_LUT))
    banks["hcal"] = replace(banks["hcal"], cluster3=1, fraction=FRACTIONS["hcal"])
    chain = await run_chain(dut, Plan(scenes, banks))

    reported = lost = 0
    for index, scene in enumerate(scenes):
        crossing = chain.scene_crossing(index)
        check_crossing(chain, crossing, scene, banks, preshower_flags(scene))

        # a center on column 0 or row 0 of a chip is no candidate on either side
        for column, row in edges[index]:
            owners = [chip for chip in ECAL_CHIPS
                      if 0 <= column - ORIGIN[chip][0] < 16 and 0 <= row - ORIGIN[chip][1] < 32]
            for chip in owners:
                parsed = chain.out_frame(chip, OutLane.CANDIDATES, crossing)
                if parsed is None:
                    continue
                local = (column - ORIGIN[chip][0], row - ORIGIN[chip][1])
                block = 2 * (local[1] // 8) + local[0] // 8
                address = (local[1] % 8) << 3 | local[0] % 8
                word = parsed.frame.payload[block]
                if word & 0x3FF and (word >> 10) & 0x3F == address:
                    chain.report(f"scene {index}: chip {chip} reports a 3x3 center on its edge "
                                 f"tower {local}")
                lost += 1
        for chip in ECAL_CHIPS:
            parsed = chain.out_frame(chip, OutLane.MAXIMA, crossing)
            if parsed is not None:
                reported += sum(1 for word in parsed.frame.payload if word & 0x3FF)
    dut._log.info("%d 3x3 maxima reported, %d edge centers dropped", reported, lost)
    if reported < 10 * len(scenes) or lost < len(scenes):
        chain.report(f"only {reported} maxima and {lost} edge centers checked")
    finish(chain)


# ----------------------------------------------------------------------------
# Commits under traffic along the chain
# ----------------------------------------------------------------------------
COMMITS       = 52
COMMIT_PERIOD = 29
FIRST_PERIOD  = 75
POOL          = 23
FREE_MARGIN   = FRAME_WORDS + 2


def mutate(rng, chip: str, bank):
    """A new bank with one or two knobs changed, each visible at the pins."""
    changes = {}
    for _ in range(int(rng.integers(1, 3))):
        if MODE[chip] == Mode.SELECTOR:
            if rng.random() < 0.25:
                changes["source_kind"] = (1 << SOURCE_LANE["hcal"]
                                          | int(rng.integers(0, 16)) & int(rng.integers(0, 16)))
            else:
                slots = list(changes.get("sel_slots", bank.sel_slots))
                slot = int(rng.integers(0, 3))
                slots[slot] = (int(rng.integers(0, 80)), slots[slot][1], int(rng.integers(0, 5)))
                changes["sel_slots"] = slots
            continue
        knob = rng.choice(("cluster3", "fraction", "erase") if MODE[chip] == Mode.ECAL
                          else ("cluster3", "fraction"))
        if knob == "cluster3":
            changes["cluster3"] = 1 - bank.cluster3
        elif knob == "fraction":
            changes["fraction"] = int(rng.integers(0, 48))
        else:
            changes["erase"] = 1 - bank.erase
    return replace(bank, **changes)


def frame_epoch(parsed):
    return None if parsed is None else parsed.frame.epoch


@cocotb.test()
async def commits_along_chain(dut):
    """52 commits under traffic, every chip at the same BX ID, each with a bank of its own."""
    rng = np.random.default_rng(seed_of("test_chain_more", "commits_along_chain"))
    pool = []
    for _ in range(POOL):
        scene = Scene.empty()
        background(scene, rng)
        for _ in range(int(rng.integers(3, 9))):
            deposit(scene.ecal, rng, int(rng.integers(0, GLOBAL_COLUMNS)),
                    int(rng.integers(0, GLOBAL_ROWS)), int(rng.integers(40, 600)))
        scene.preshower[:] = rng.random(scene.preshower.shape) < 0.08
        hcal_showers(scene, rng, int(rng.integers(1, 4)))
        pool.append(scene)
    span = FIRST_PERIOD + COMMIT_PERIOD * (COMMITS - 2) + 24
    scenes = [pool[index % POOL] for index in range(span)]

    first_banks = chain_banks()
    for chip in ECAL_CHIPS:
        first_banks[chip] = replace(first_banks[chip], pid_lut=list(PHOTON_LUT))
    plan = Plan(scenes, first_banks)
    chain = Chain(dut, plan, seed=cocotb.RANDOM_SEED)
    regs = chain.regs
    started = time.perf_counter()
    await chain.start()
    await chain.begin()

    # commit k fires at crossing commit_crossings[k - 1], bank k is its bank
    banks = {chip: {0: BankConfig(), 1: first_banks[chip]} for chip in CHIPS}
    commits = {chip: [Commit(arm_cycle=chain.arm_cycles[chip], commit_bx=chain.commit_bx)]
               for chip in CHIPS}
    commit_crossings = [plan.first]
    for count in range(2, COMMITS + 1):
        previous = commit_crossings[-1]
        crossing = previous + (FIRST_PERIOD if count == 2 else COMMIT_PERIOD)
        commit_bx = chain.timeline.bx(crossing)
        for chip in CHIPS:
            await chain.until(chain.header_cycle(chip, OutLane.MAXIMA, previous) + FREE_MARGIN)
            status = await chain.read(chip, regs.REG_STATUS)
            free = status >> regs.STATUS_SHADOW_FREE_SHIFT & 1
            armed = status >> regs.STATUS_ARMED_SHIFT & 1
            epoch = status >> regs.STATUS_EPOCH_SHIFT & 0xF
            if not free or armed or epoch != (count - 1) & 0xF:
                chain.report(f"commit {count} chip {chip}: STATUS {status:#x} before the "
                             f"shadow writes, epoch {(count - 1) & 0xF} expected")
            bank = mutate(rng, chip, banks[chip][count - 1])
            banks[chip][count] = bank
            for offset, value in changed_words(banks[chip][count - 2], bank).items():
                await chain.write(chip, regs.BANK_SHADOW_BASE + offset, value)
            await chain.write(chip, regs.REG_COMMIT_BX, commit_bx)
            await chain.write(chip, regs.REG_CONTROL, 1 << regs.CONTROL_ARM_SHIFT)
            commits[chip].append(Commit(arm_cycle=chain.cycle, commit_bx=commit_bx))
            due = (chain.timeline.start(crossing + chain.delays[chip].h_left)
                   + chain.delays[chip].phase)
            assert chain.cycle + 2 < due, \
                f"commit {count} chip {chip}: ARM in cycle {chain.cycle}, commit due in {due}"
        commit_crossings.append(crossing)

    chain.model_commits = commits
    chain.model_banks = banks
    chain.final_epoch = COMMITS & 0xF
    await chain.end()
    simulated = time.perf_counter()
    chain.run_models()
    compared = chain.compare_models()
    chain.check_lane_status()
    dut._log.info("%d cycles simulated in %.1f s, chip models run in %.1f s, frames compared %s",
                  chain.cycle, simulated - started, time.perf_counter() - simulated, compared)

    def count_at(crossing: int) -> int:
        return sum(1 for first in commit_crossings if first <= crossing)

    # every frame of a crossing, at every chip and every linked input, carries its epoch
    epochs_checked = 0
    for index in range(len(scenes)):
        crossing = plan.first + index
        want = count_at(crossing) & 0xF
        seen = {}
        for chip in CHIPS:
            for out_lane in (OutLane.MAXIMA, OutLane.CANDIDATES):
                if chip == "hcal" and out_lane == OutLane.CANDIDATES:
                    continue
                seen[f"{chip} {OutLane(out_lane).name}"] = frame_epoch(
                    chain.out_frame(chip, out_lane, crossing))
            for lane in chain.linked_lanes(chip):
                seen[f"{chip} lane {lane}"] = frame_epoch(chain.in_frame(chip, lane, crossing))
        wrong = {name: epoch for name, epoch in seen.items() if epoch != want}
        if wrong:
            chain.report(f"crossing {crossing}: epoch {want} expected, seen {wrong}")
        epochs_checked += len(seen)

    # end to end under each crossing's own banks, and boundaries the old banks would show
    flags_cache = {}
    visible = 0
    for index, scene in enumerate(scenes):
        crossing = plan.first + index
        count = count_at(crossing)
        crossing_banks = {chip: banks[chip][count] for chip in CHIPS}
        rule = flags_cache.setdefault(id(scene), preshower_flags(scene))
        check_crossing(chain, crossing, scene, crossing_banks, rule)
        if crossing in commit_crossings[1:]:
            old = {chip: banks[chip][count - 1] for chip in CHIPS}
            new_result = expected_crossing(scene, crossing_banks, rule)
            old_result = expected_crossing(scene, old, rule)
            sel_new = selection(selector_inputs(*new_result), crossing_banks["sel"].source_kind,
                                crossing_banks["sel"].sel_slots, 0)
            sel_old = selection(selector_inputs(*old_result), old["sel"].source_kind,
                                old["sel"].sel_slots, 0)
            visible += sel_new != sel_old
    dut._log.info("%d commits, %d frame epochs checked, %d of %d commit crossings differ "
                  "at the selector under the old banks", COMMITS, epochs_checked, visible,
                  COMMITS - 1)
    if visible < (COMMITS - 1) // 2:
        chain.report(f"only {visible} commit boundaries visible at the selector")
    finish(chain)


# ----------------------------------------------------------------------------
# Failover on one ECAL chip, BCR error on another
# ----------------------------------------------------------------------------
SPARE_LANE      = 23
FAILED_LANE     = 0
FAILOVER_SCENE  = 12
BCR_ERROR_SCENE = 30
BCR_RESYNC_GAP  = 6
BCR_AHEAD       = 2


@cocotb.test()
async def failover_and_bcr_error(dut):
    """B loses lane 0 onto a standby spare, C takes a BCR error, both flagged at the selector."""
    rng = np.random.default_rng(seed_of("test_chain_more", "failover_and_bcr_error"))
    scenes = []
    for _ in range(BCR_ERROR_SCENE + BCR_RESYNC_GAP + 56):
        scene = Scene.empty()
        background(scene, rng)
        for _ in range(int(rng.integers(4, 10))):
            deposit(scene.ecal, rng, int(rng.integers(0, GLOBAL_COLUMNS)),
                    int(rng.integers(0, GLOBAL_ROWS)), int(rng.integers(40, 600)))
        hcal_showers(scene, rng, int(rng.integers(1, 4)))
        scenes.append(scene)

    banks = chain_banks()
    banks["b"] = replace(banks["b"], failover_en=1, spare_en=1, spare_lane=SPARE_LANE)
    plan = Plan(scenes, banks, spares={"b": SPARE_LANE})
    chain = Chain(dut, plan, seed=cocotb.RANDOM_SEED)
    failed = plan.first + FAILOVER_SCENE
    tower = input_type(Mode.ECAL, FAILED_LANE)

    # the primary dies at the failover crossing, the sender moves to the spare one later
    def sender(lane: int, crossing: int, frame: Frame):
        if lane == FAILED_LANE and crossing >= failed:
            return None
        if lane == SPARE_LANE and crossing > failed:
            return Frame(bx=frame.bx, lane_id=FAILED_LANE, ftype=tower,
                         payload=chain.payload("b", FAILED_LANE, crossing))
        return frame

    chain.source_hooks["b"] = sender
    regs = chain.regs
    started = time.perf_counter()
    await chain.start()
    await chain.begin()
    await chain.until(chain.timeline.start(failed - 1))
    spare_status = await chain.read("b", chain.lane_address(SPARE_LANE, regs.LANE_STATUS))

    # C takes a BCR_OFFSET that puts it ahead, then the one that brings it back
    errors = []
    for number, scene in enumerate((BCR_ERROR_SCENE, BCR_ERROR_SCENE + BCR_RESYNC_GAP)):
        crossing = plan.first + scene
        await chain.until(chain.timeline.start(crossing - 4))
        for chip in CHIPS:
            offset = chain.timeline.bx(crossing + 1)
            if chip == "c" and number == 0:
                offset = (offset + BCR_AHEAD) % ORBIT_LEN
            await chain.write(chip, regs.REG_BCR_OFFSET, offset)
            chain.setup_writes[chip].append(SetupWrite(cycle=chain.cycle, bcr_offset=offset))
        errors.append(await chain.bcr_at(chain.timeline.start(crossing + 1) - BCR_EFFECT))
    await chain.end()

    counters = {}
    for chip in CHIPS:
        counters[chip] = (await chain.read(chip, regs.REG_BCR_ERRORS),
                          await chain.read(chip, regs.REG_IRQ_STATUS)
                          >> regs.IRQ_STATUS_BCR_ERROR_SHIFT & 1)
    failovers = await chain.read("b", chain.lane_address(FAILED_LANE, regs.LANE_CNT_FAILOVER))

    simulated = time.perf_counter()
    chain.run_models()
    compared = chain.compare_models()
    chain.check_lane_status()
    dut._log.info("%d cycles simulated in %.1f s, chip models run in %.1f s, frames compared %s",
                  chain.cycle, simulated - started, time.perf_counter() - simulated, compared)

    # registers
    for chip in CHIPS:
        want = (2, 1) if chip == "c" else (0, 0)
        if counters[chip] != want:
            chain.report(f"chip {chip}: BCR_ERRORS and IRQ BCR_ERROR {counters[chip]}, "
                         f"expected {want}")
    if failovers != 1 or spare_status & 3 != regs.SYNC_LOCKED:
        chain.report(f"chip b: CNT_FAILOVER {failovers}, spare LANE_STATUS {spare_status:#x} "
                     f"before the failover")

    # B pays exactly the failover crossing, C a window after each BCR error
    crossings = [plan.first + index for index in range(len(scenes))]
    flagged = {chip: {crossing for crossing in crossings
                      if out_flagged(chain, chip, OutLane.MAXIMA, crossing)}
               for chip in CHIPS}
    if flagged["b"] != {failed}:
        chain.report(f"chip b flagged crossings {sorted(flagged['b'])}, only {failed} expected")
    window = [crossing for crossing in crossings
              if chain.timeline.start(crossing) > errors[0]
              and chain.timeline.start(crossing) < errors[1] + 32 * 10]
    if not flagged["c"] or len(flagged["c"]) < 32 or not set(window) & flagged["c"]:
        chain.report(f"chip c flagged crossings {sorted(flagged['c'])} after BCR errors in "
                     f"cycles {errors}")

    # both reach the selector: every crossing flagged at B or C is flagged there
    for chip in ("b", "c"):
        missing = sorted(flagged[chip] - flagged["sel"])
        if missing:
            chain.report(f"crossings {missing} flagged at chip {chip} but not at the selector")
    for out_lane in (OutLane.MAXIMA, OutLane.CANDIDATES):
        for crossing in sorted(flagged["sel"]):
            if not out_flagged(chain, "sel", out_lane, crossing):
                chain.report(f"selector {OutLane(out_lane).name} of crossing {crossing} not "
                             f"flagged like its maxima lane")

    # the rest of the run is clean and right end to end
    affected = set().union(*flagged.values())
    clean = [crossing for crossing in crossings if crossing not in affected]
    flags = constant_flags(ECAL_FLAGS)
    for crossing in clean:
        check_crossing(chain, crossing, scenes[crossing - plan.first], banks, flags)
    tail = [crossing for crossing in clean if crossing > max(affected)]
    dut._log.info("flagged at the selector: %d crossings, %d clean crossings checked end to end "
                  "(%d after the last flag)", len(flagged["sel"]), len(clean), len(tail))
    if len(tail) < 10 or failed - 1 not in clean:
        chain.report(f"too few clean crossings around the faults: {len(tail)} after them")
    finish(chain)


# ----------------------------------------------------------------------------
# Link delays spread over the alignment window
# ----------------------------------------------------------------------------
SPREAD_DELAYS = {
    "a":    Delay(h_left=2, h_down=7, align=13, phase=4),
    "b":    Delay(h_left=2, h_down=7, align=13, phase=4),
    "c":    Delay(h_left=2, h_down=7, align=13, phase=4),
    "d":    Delay(h_left=2, h_down=7, align=13, phase=4),
    "hcal": Delay(h_left=2, h_down=2, align=23, phase=9),
    "sel":  Delay(h_left=1, h_down=1, align=29, phase=3),
}
SPREAD_LINK_DELAYS = (3, 25, 6, 28, 8, 30, 55, 17, 3, 40, 75, 100, 6)


@cocotb.test()
async def link_delays_spread(dut):
    """Link delays of 3 to 100 cycles, different on every chip, within every window."""
    links = tuple(replace(link, delay=delay) for link, delay in zip(LINKS, SPREAD_LINK_DELAYS))
    rng = np.random.default_rng(seed_of("test_chain_more", "link_delays_spread"))
    scenes = []
    for _ in range(30):
        scene = Scene.empty()
        background(scene, rng)
        for _ in range(int(rng.integers(4, 12))):
            deposit(scene.ecal, rng, int(rng.integers(0, GLOBAL_COLUMNS)),
                    int(rng.integers(0, GLOBAL_ROWS)), int(rng.integers(20, 700)))
        random_preshower(scene, rng)
        hcal_showers(scene, rng, int(rng.integers(1, 5)))
        scenes.append(scene)

    banks = chain_banks()
    plan = Plan(scenes, banks, delays=dict(SPREAD_DELAYS), links=links)
    chain = await run_chain(dut, plan)

    # window distance of every linked lane, as the main release sees it
    distances = {}
    for chip in CHIPS:
        delay = chain.delays[chip]
        for lane in chain.linked_lanes(chip):
            latency = chain.lane_latency(chip, lane)
            distances[f"{chip} {lane}"] = delay.align - (latency + 2 - delay.phase) // 10
    dut._log.info("window distances of the linked lanes: %s", distances)

    flags = constant_flags(ECAL_FLAGS)
    for index, scene in enumerate(scenes):
        crossing = chain.scene_crossing(index)
        check_crossing(chain, crossing, scene, banks, flags)
        for link in links:
            parsed = chain.in_frame(link.receiver, link.lane, crossing)
            seen = None if parsed is None else (parsed.ok, parsed.frame.bx, parsed.frame.degraded)
            if seen != (True, chain.timeline.bx(crossing), 0):
                chain.report(f"scene {index}: {link.receiver} lane {link.lane} frame (ok, bx, "
                             f"degraded) {seen}")
    sel = [value for name, value in distances.items() if name.startswith("sel")]
    if max(sel) - min(sel) < 8:
        chain.report(f"selector window distances {sel} are not spread")
    finish(chain)


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [
    "commits_along_chain",
    "hadron_straddles_ecal_chips",
    "cluster3_along_chain",
    "failover_and_bcr_error",
    "link_delays_spread",
]

ZERO_INITIAL_STATE = ("+verilator+rand+reset+0",)


@pytest.mark.parametrize("testcase", TESTS)
def test_chain_more(testcase):
    sim.run("epc_chain", __file__, testcase=testcase, plusargs=ZERO_INITIAL_STATE)

# ============================================================================
# test_pi0.py : neutral-pion tag of the ECAL chip at the pins
# ============================================================================
from collections import Counter
from dataclasses import dataclass, replace
from itertools import product
from typing import Dict, List, Optional, Sequence, Tuple

import cocotb
import numpy as np
import pytest

import sim
from model import cluster, pi0, showers
from model.chip import down_payload
from model.config import BankConfig
from model.frames import FrameType, Mode, OutLane
from tb import regs
from tb.cases import seed_of
from tb.env import Delay
from test_cluster_path import (Outcome, Plan, bank_for, check_frames, commit_banks,
                               expected_results, finish, irq_record, outcome_at_end, plan_env,
                               program, released, used_lanes)
from test_hcal import program_tables

# ----------------------------------------------------------------------------
# Register fields and word layout
# ----------------------------------------------------------------------------
REGS          = regs.load()
SHADOW        = REGS.BANK_SHADOW_BASE
MASS_MAX      = REGS.BK_PI0_MASS_HI_MASK
OPEN_WINDOW   = (0, MASS_MAX)

ET_MASK       = 0x3FF
FIELDS_MASK   = (1 << 26) - 1
TAG_LSB       = 26
TAG_MASK      = 0xF
SATURATED     = 1023
NUM_BLOCKS    = 8
MAXIMA_LANES  = (OutLane.MAXIMA, OutLane.CANDIDATES)
# halo points late enough for every lane, so the halo frames carry data
HALO_DELAY    = Delay(h_left=2, h_down=2, align=4, phase=0)

# ----------------------------------------------------------------------------
# PID LUT patterns
# ----------------------------------------------------------------------------
# LUT entries {match[3:0], preshower[3:0]} read by the placed clusters. An
# anchor next to a placed cluster sees at most two of its preshower bits,
# which no entry below holds, so it reads flags 0.
PHOTON        = 0x0F
ELECTRON      = 0xFF
BOTH          = 0x07
NO_FLAG       = 0x00
# Photon with a bi-pad beside cell 3 only. It is the one entry of LUT word 8
# in use, so the parity test can spoil it alone.
PHOTON_ALT    = 0x8F
ALT_LUT_WORD  = PHOTON_ALT >> 4

PATTERN_FLAGS = {PHOTON: 1, ELECTRON: 2, BOTH: 3, PHOTON_ALT: 1}


def pattern_lut() -> List[int]:
    lut = [0] * 256
    for entry, flags in PATTERN_FLAGS.items():
        lut[entry] = flags
    return lut


# ----------------------------------------------------------------------------
# Placed clusters and scenes
# ----------------------------------------------------------------------------
@dataclass(frozen=True)
class Placed:
    """A cluster whose 2x2 anchor and 3x3 center is (column, row)."""

    column: int
    row: int
    et: int
    entry: int = PHOTON

    @property
    def block(self) -> int:
        return cluster.block_of(self.column, self.row)

    @property
    def address(self) -> int:
        return cluster.address_of(self.column, self.row)


@dataclass(frozen=True)
class Scene:
    """Clusters of one crossing and the (lead, partner) blocks they make.

    ``spoiled`` is the pair when PHOTON_ALT reads bad parity.
    """

    name: str
    clusters: Tuple[Placed, ...]
    pair: Optional[Tuple[int, int]]
    spoiled: Optional[Tuple[int, int]] = None

    def pair_under(self, bank: BankConfig) -> Optional[Tuple[int, int]]:
        return self.spoiled if bank.pid_parity_bad[PHOTON_ALT] else self.pair


# one position per block, away from the block edges
BLOCK_SPOT = {0: (2, 3), 1: (12, 1), 2: (5, 12), 3: (9, 14),
              4: (1, 18), 5: (14, 21), 6: (4, 27), 7: (11, 29)}


def at(block: int, et: int, entry: int = PHOTON) -> Placed:
    return Placed(*BLOCK_SPOT[block], et, entry)


def cells_of(column: int, row: int) -> List[Tuple[int, int]]:
    return [(column, row), (column + 1, row), (column, row + 1), (column + 1, row + 1)]


def cluster_towers(et: int) -> List[int]:
    """Towers of the four cells summing to ``et``, the first one the highest.

    Every 2x2 that holds a saturated tower reports 1023, and the lowest anchor
    wins, so a saturated cluster has its 255 in cell 3. It suits 2x2 mode only.
    """
    if et == SATURATED:
        return [40, 30, 20, 255]
    first = min(254, (et + 1) // 2)
    rest = et - first
    return [first, (rest + 2) // 3, (rest + 1) // 3, rest // 3]


def draw_pattern(preshower, bipad, column: int, row: int, entry: int, polarity: int):
    """Preshower and bi-pad bits that make anchor (column, row) read LUT ``entry``."""
    side = 1 if polarity == 0 else -1
    cells = cells_of(column, row)
    for index, (x, y) in enumerate(cells):
        preshower[y, x + 1] = entry >> index & 1

    # a bi-pad on the cell or on its bending side, leaving the other cells unmatched
    matched = [index for index in range(4) if entry >> (4 + index) & 1]
    for shifts in product((0, side), repeat=len(matched)):
        trial = bipad.copy()
        for index, shift in zip(matched, shifts):
            x, y = cells[index]
            trial[y, x + shift + 1] = 1
        if cluster.lut_address((column, row), polarity, preshower, trial) == entry:
            bipad[:] = trial
            return
    raise ValueError(f"no bi-pad pattern reads LUT entry {entry:#04x}")


def scene_lanes(clusters: Sequence[Placed], rng, polarity: int = 0, noise: float = 0.05,
                extra_showers: int = 0) -> List[List[int]]:
    """Background of 5 to 10 percent, cleared around each placed cluster."""
    towers = showers.background(rng, rng.uniform(0.05, 0.10))
    for _ in range(extra_showers):
        showers.add_shower(towers, rng, int(rng.integers(0, cluster.IMAGE_COLS)),
                           int(rng.integers(0, cluster.IMAGE_ROWS)), int(rng.integers(20, 600)))
    shape = (cluster.PS_ROWS, cluster.PS_COLS)
    preshower = (rng.random(shape) < noise).astype(np.int64)
    bipad = (rng.random(shape) < noise).astype(np.int64)

    # clear first, so that no cluster wipes the bits of another
    for placed in clusters:
        column, row = placed.column, placed.row
        towers[max(0, row - 1):row + 3, max(0, column - 1):column + 3] = 0
        preshower[max(0, row - 1):row + 3, max(0, column - 1):column + 5] = 0
        bipad[max(0, row - 1):row + 3, max(0, column - 1):column + 5] = 0

    for placed in clusters:
        for (x, y), value in zip(cells_of(placed.column, placed.row), cluster_towers(placed.et)):
            towers[y, x] = value
        draw_pattern(preshower, bipad, placed.column, placed.row, placed.entry, polarity)
    return showers.crossing_payloads(towers, preshower, bipad)


# ----------------------------------------------------------------------------
# Tag rule of the specification
# ----------------------------------------------------------------------------
def found_words(lanes, bank: BankConfig) -> List[int]:
    """Model maxima of one crossing before erase, bits 25:0."""
    result = cluster.crossing_result(released(lanes, bank, bank.chip_mode), bank)
    return [word & FIELDS_MASK for word in result.unerased_words]


def tower(block: int, word: int) -> Tuple[int, int]:
    """(column, row) of a maximum from its block and address."""
    address = word >> 10 & 0x3F
    return 8 * (block % 2) + (address & 7), 8 * (block // 2) + (address >> 3)


def spec_pair(words: Sequence[int], min_et: int) -> Optional[Tuple[int, int, int]]:
    """(lead, partner, M) of the two leading photons, written from the specification."""
    photons = [block for block, word in enumerate(words)
               if word >> 16 & 3 == 1 and word & ET_MASK > min_et]
    if len(photons) < 2:
        return None
    lead, partner = sorted(photons, key=lambda block: (-(words[block] & ET_MASK), block))[:2]
    lead_column, lead_row = tower(lead, words[lead])
    partner_column, partner_row = tower(partner, words[partner])
    distance = (lead_column - partner_column) ** 2 + (lead_row - partner_row) ** 2
    return lead, partner, (words[lead] & ET_MASK) * (words[partner] & ET_MASK) * distance


def spec_tag(words: Sequence[int], bank: BankConfig) -> Optional[Tuple[int, int]]:
    if bank.chip_mode != Mode.ECAL or not bank.pi0_enable:
        return None
    pair = spec_pair(words, bank.pi0_min_et)
    if pair is None or not bank.pi0_mass_lo <= pair[2] <= bank.pi0_mass_hi:
        return None
    return pair[0], pair[1]


def tag_fields(tag: Optional[Tuple[int, int]]) -> List[int]:
    """Bits 29:26 of the eight maxima words."""
    fields = [0] * NUM_BLOCKS
    if tag is not None:
        fields[tag[0]] = 1 | tag[1] << 1
    return fields


def tags_of(words: Sequence[int]) -> List[int]:
    return [word >> TAG_LSB & TAG_MASK for word in words]


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
def probe_banks(banks: Sequence[BankConfig]) -> List[BankConfig]:
    """One bank per setting that changes the maxima or the photons, the window aside."""
    kept = {}
    for bank in banks:
        key = (bank.cluster3, bank.fraction, bank.polarity, bank.pi0_min_et,
               tuple(bank.pid_lut), tuple(bank.pid_parity_bad))
        kept.setdefault(key, bank)
    return list(kept.values())


def realized(lanes, scene: Scene, bank: BankConfig) -> bool:
    """True when the model finds the scene's clusters, and no other photon above MIN_ET."""
    words = found_words(lanes, bank)
    placed = {item.block: item for item in scene.clusters}
    for block, word in enumerate(words):
        et, address, flags = word & ET_MASK, word >> 10 & 0x3F, word >> 16 & 3
        if block in placed:
            item = placed[block]
            want = 0 if bank.pid_parity_bad[item.entry] else bank.pid_lut[item.entry]
            if (et, address, flags) != (item.et, item.address, want):
                return False
        elif flags == 1 and et > bank.pi0_min_et:
            return False

    pair = spec_pair(words, bank.pi0_min_et)
    made = None if pair is None else pair[:2]
    assert made == scene.pair_under(bank), \
        f"scene {scene.name} makes the pair {made}, not {scene.pair_under(bank)}"
    return True


def scene_crossings(scenes: Sequence[Scene], banks: Sequence[BankConfig], rng, count: int,
                    polarity: int = 0, noise: float = 0.05) -> List[List[List[int]]]:
    """Crossing ``n`` carries scene ``n mod len(scenes)``, redrawn until every bank sees it."""
    probes = probe_banks(banks)
    crossings = []
    for crossing in range(count):
        scene = scenes[crossing % len(scenes)]
        for _ in range(20):
            lanes = scene_lanes(scene.clusters, rng, polarity, noise)
            if all(realized(lanes, scene, bank) for bank in probes):
                break
        else:
            raise AssertionError(f"scene {scene.name}: the background hides it in 20 draws")
        crossings.append(lanes)
    return crossings


def pi0_bank(cluster3: int = 0, window=OPEN_WINDOW, min_et: int = 100, enable: int = 1,
             **changes) -> BankConfig:
    settings = dict(cluster3=cluster3, fraction=16 if cluster3 else 0, pid_lut=pattern_lut())
    bank = bank_for(Mode.ECAL, **{**settings, **changes})
    return replace(bank, pi0_enable=enable, pi0_min_et=min_et, pi0_mass_lo=window[0],
                   pi0_mass_hi=window[1])


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
def pi0_words(bank: BankConfig) -> Dict[int, int]:
    control = (bank.pi0_min_et << REGS.BK_PI0_CTRL_MIN_ET_SHIFT & REGS.BK_PI0_CTRL_MIN_ET_MASK
               | bank.pi0_enable << REGS.BK_PI0_CTRL_ENABLE_SHIFT & REGS.BK_PI0_CTRL_ENABLE_MASK)
    return {REGS.BK_PI0_CTRL: control,
            REGS.BK_PI0_MASS_LO: bank.pi0_mass_lo & REGS.BK_PI0_MASS_LO_MASK,
            REGS.BK_PI0_MASS_HI: bank.pi0_mass_hi & REGS.BK_PI0_MASS_HI_MASK}


async def program_pi0(env, known: Dict, bank: BankConfig):
    """PI0 registers of the shadow bank, which read zero after reset."""
    for offset, value in pi0_words(bank).items():
        if known.get(offset, 0) != value:
            await env.write(SHADOW + offset, value)
            known[offset] = value


async def execute(dut, plan: Plan, tables: bool = False) -> Outcome:
    """Run the crossings with a commit per bank. ``tables`` writes the HCAL tables too."""
    env = await plan_env(dut, plan)
    table_cycles = 8_000 * len(plan.banks) if tables else 0
    env.cycle_limit = env.cycle + 10 * (len(plan.lanes) + 40 * len(plan.banks)) + table_cycles \
        + 10_000
    for crossing, lanes in enumerate(plan.lanes):
        for lane in used_lanes(plan.mode):
            env.serializer.set_payload(lane, crossing, lanes[lane])
    irq_samples = await irq_record(env, plan)

    async def write_bank(known: Dict, bank: BankConfig, index: int):
        await program(env, known, bank, plan.parity_words.get(index, ()))
        await program_pi0(env, known, bank)
        if tables:
            await program_tables(env, known, bank)

    bcr_cycle, commits = await commit_banks(env, plan, write_bank)
    return await outcome_at_end(env, plan, commits, irq_samples, bcr_cycle)


def seen_frames(outcome: Outcome, lane: OutLane, count: int) -> Dict[int, object]:
    """Received frames of an output lane by crossing, where a header came in its cycle."""
    env = outcome.env
    received = {item.cycle: item for item in env.monitors[lane].frames}
    return {crossing: received[env.header_cycle(lane, crossing)] for crossing in range(count)
            if env.header_cycle(lane, crossing) in received}


def check_tags(outcome: Outcome, results) -> Counter:
    """Bits 29:26 of the model and of the pins against the rule of the specification.

    Returns the tagged and untagged crossings per epoch.
    """
    seen = {lane: seen_frames(outcome, lane, len(results)) for lane in MAXIMA_LANES}
    tally = Counter()
    for crossing, (epoch, bank, result, _) in enumerate(results):
        words = [word & FIELDS_MASK for word in result.unerased_words]
        tag = spec_tag(words, bank)
        want = tag_fields(tag)
        lanes = {OutLane.MAXIMA: result.max_words}
        if bank.chip_mode == Mode.ECAL:
            lanes[OutLane.CANDIDATES] = result.unerased_words
        for lane, model_words in lanes.items():
            if tags_of(model_words) != want:
                outcome.report(f"model {lane.name} crossing {crossing}: tag bits "
                               f"{tags_of(model_words)}, the specification gives {want}")
            item = seen[lane].get(crossing)
            if item is not None and tags_of(item.payload) != want:
                outcome.report(f"{lane.name} crossing {crossing}: tag bits "
                               f"{tags_of(item.payload)}, expected {want}")

        if tag is not None:
            tally[(epoch, "tagged")] += 1
        elif bank.chip_mode == Mode.ECAL and spec_pair(words, bank.pi0_min_et) is not None:
            tally[(epoch, "pair not tagged")] += 1
        else:
            tally[(epoch, "no pair")] += 1
    return tally


def check_halo(outcome: Outcome, plan: Plan, results) -> None:
    """Halo frames of every crossing, which the tag must leave alone."""
    env = outcome.env
    for lane, frame_type in ((OutLane.HALO_LEFT, FrameType.HALO_COL),
                             (OutLane.HALO_DOWN, FrameType.HALO_ROW)):
        for cycle, text in env.monitors[lane].errors:
            if cycle >= outcome.bcr_cycle:
                outcome.report(f"{lane.name} cycle {cycle}: {text}")
        seen = seen_frames(outcome, lane, len(results))
        for crossing, (epoch, bank, _, _) in enumerate(results):
            lanes = released(plan.lanes[crossing], bank, bank.chip_mode)
            payload = lanes[0] if lane == OutLane.HALO_LEFT else down_payload(lanes)
            want = (env.timeline.bx(crossing), bank.out_lane_id[lane], epoch, int(frame_type), 0,
                    list(payload))
            item = seen.get(crossing)
            if item is None:
                outcome.report(f"{lane.name} crossing {crossing}: no header")
                continue
            frame = item.frame
            got = (frame.bx, frame.lane_id, frame.epoch, frame.ftype, frame.degraded,
                   list(frame.payload))
            if got != want:
                outcome.report(f"{lane.name} crossing {crossing} (bx, lane id, epoch, type, "
                               f"degraded, payload): seen {got}, expected {want}")


def require_scenes(outcome: Outcome, plan: Plan, scenes: Sequence[Scene]):
    """Every scene ran under every programmed bank."""
    ran = {(outcome.epoch(crossing), crossing % len(scenes)) for crossing in range(len(plan.lanes))}
    missing = [(epoch, scene.name) for epoch in range(1, len(plan.banks) + 1)
               for index, scene in enumerate(scenes) if (epoch, index) not in ran]
    assert not missing, f"scenes that did not run under a bank (epoch, scene): {missing[:6]}"


def require(tally: Counter, wanted: Dict[int, Sequence[str]]):
    missing = [(epoch, name) for epoch, names in wanted.items() for name in names
               if not tally[(epoch, name)]]
    assert not missing, f"no crossing of (epoch, outcome) {missing}, tally {dict(tally)}"


async def run_scenes(dut, name: str, scenes: Sequence[Scene], banks: Sequence[BankConfig],
                     polarity: int = 0, noise: float = 0.05, parity_words=None, lanes=None,
                     gap: Optional[int] = None, module: str = "test_pi0"):
    """Scenes in turn under every bank, or the given crossings, every frame compared with
    the model. ``gap`` crossings pass between a free shadow bank and the next commit."""
    gap = len(scenes) if gap is None else gap
    if lanes is None:
        rng = np.random.default_rng(seed_of(module, name))
        count = 6 + len(banks) * (gap + 16)
        lanes = scene_crossings(scenes, banks, rng, count, polarity, noise)
    plan = Plan(Mode.ECAL, list(banks), lanes, delay=HALO_DELAY, commit_gap=gap,
                parity_words=parity_words or {})
    outcome = await execute(dut, plan)
    results = expected_results(plan, outcome)
    check_frames(outcome, results)
    check_halo(outcome, plan, results)
    tally = check_tags(outcome, results)
    finish(outcome)
    if scenes:
        require_scenes(outcome, plan, scenes)
    dut._log.info("%d crossings, commits at %s, %s", len(lanes), outcome.commits, dict(tally))
    return outcome, plan, results, tally


# ----------------------------------------------------------------------------
# Mass window
# ----------------------------------------------------------------------------
# The worked example of the specification in both orders, and three pairs
# whose M are 7,800,560, 7,800,561 and 7,800,562.
WINDOW_SCENES = (
    Scene("worked example", (Placed(3, 2, 300), Placed(12, 9, 200)), (0, 3)),
    Scene("worked example swapped", (Placed(12, 9, 300), Placed(3, 2, 200)), (3, 0)),
    Scene("one below", (Placed(5, 3, 694), Placed(9, 5, 562)), (0, 1)),
    Scene("middle", (Placed(11, 9, 383), Placed(3, 12, 279)), (3, 2)),
    Scene("one above", (Placed(4, 20, 814), Placed(5, 26, 259)), (4, 6)),
)
WORKED_MASS = 7_800_000
MIDDLE_MASS = 7_800_561


def scene_masses(scenes: Sequence[Scene], lanes, bank: BankConfig) -> Dict[str, int]:
    """M of each scene from the model's mass(), checked against the hand figures."""
    masses = {}
    for crossing, scene in enumerate(scenes):
        words = found_words(lanes[crossing], bank)
        lead, partner = scene.pair
        masses[scene.name] = pi0.mass(words, lead, partner)
        own = spec_pair(words, bank.pi0_min_et)
        assert own is not None and own[2] == masses[scene.name], \
            f"{scene.name}: mass() gives {masses[scene.name]}, the specification {own}"
    assert masses["worked example"] == WORKED_MASS, masses
    assert masses["one below"] + 1 == masses["middle"] == MIDDLE_MASS == masses["one above"] - 1, \
        masses
    return masses


async def mass_window(dut, cluster3: int):
    rng = np.random.default_rng(seed_of("test_pi0", "mass_window") + cluster3)
    reference = pi0_bank(cluster3)
    count = 6 + 5 * (len(WINDOW_SCENES) + 16)
    lanes = scene_crossings(WINDOW_SCENES, [reference], rng, count)
    masses = scene_masses(WINDOW_SCENES, lanes, reference)

    worked, low, high = masses["worked example"], masses["one below"], masses["one above"]
    windows = [(worked + 1, MASS_MAX),
               (worked, worked),
               (MIDDLE_MASS, MIDDLE_MASS),
               (0, worked - 1),
               (low, high)]
    banks = [pi0_bank(cluster3, window) for window in windows]
    *_, tally = await run_scenes(dut, "mass_window", WINDOW_SCENES, banks, lanes=lanes)
    require(tally, {1: ("tagged", "pair not tagged"), 2: ("tagged", "pair not tagged"),
                    3: ("tagged", "pair not tagged"), 4: ("pair not tagged",),
                    5: ("tagged", "pair not tagged")})


@cocotb.test()
async def mass_window_2x2(dut):
    """M at LO - 1, LO, HI and HI + 1 in 2x2 mode."""
    await mass_window(dut, 0)


@cocotb.test()
async def mass_window_3x3(dut):
    """M at LO - 1, LO, HI and HI + 1 in 3x3 mode."""
    await mass_window(dut, 1)


# ----------------------------------------------------------------------------
# Photon rule and ranking
# ----------------------------------------------------------------------------
RULE_MIN_ET = 150
RULE_SCENES = (
    Scene("electron leads", (at(2, 600, ELECTRON), at(0, 400), at(5, 250)), (0, 5)),
    Scene("both flags lead", (at(3, 500, BOTH), at(0, 400), at(5, 250)), (0, 5)),
    Scene("no flag leads", (at(6, 700, NO_FLAG), at(1, 400), at(4, 250)), (1, 4)),
    Scene("every kind", (at(2, 600, ELECTRON), at(3, 500, BOTH), at(6, 700, NO_FLAG),
                         at(0, 400), at(5, 250)), (0, 5)),
    Scene("electron second", (at(0, 400), at(7, 300, ELECTRON)), None),
    Scene("both flags second", (at(0, 400), at(7, 300, BOTH)), None),
    Scene("no flag second", (at(0, 400), at(7, 300, NO_FLAG)), None),
    Scene("partner at MIN_ET", (at(4, 300), at(2, RULE_MIN_ET)), None),
    Scene("partner at MIN_ET + 1", (at(4, 300), at(2, RULE_MIN_ET + 1)), (4, 2)),
    Scene("both at MIN_ET + 1", (at(6, RULE_MIN_ET + 1), at(1, RULE_MIN_ET + 1)), (1, 6)),
)


@cocotb.test()
async def photon_rule(dut):
    """Electron, both-flag and no-flag maxima and ET at MIN_ET are no photons, both modes."""
    banks = [pi0_bank(0, min_et=RULE_MIN_ET),
             pi0_bank(1, min_et=RULE_MIN_ET, polarity=1)]
    *_, tally = await run_scenes(dut, "photon_rule", RULE_SCENES, banks)
    require(tally, {1: ("tagged", "no pair"), 2: ("tagged", "no pair")})


RANK_SCENES = (
    Scene("two photons", (at(3, 400), at(4, 200)), (3, 4)),
    Scene("equal ETs", (at(5, 300), at(2, 300)), (2, 5)),
    Scene("three equal ETs", (at(7, 300), at(1, 300), at(4, 300)), (1, 4)),
    Scene("equal partners", (at(6, 500), at(4, 300), at(1, 300)), (6, 1)),
    Scene("equal leads", (at(3, 400), at(0, 400), at(1, 350)), (0, 3)),
    Scene("four photons", (at(6, 500), at(1, 400), at(3, 350), at(0, 200)), (6, 1)),
    Scene("eight photons", tuple(at(block, et) for block, et in
                                 enumerate((210, 620, 330, 980, 450, 560, 700, 150))), (3, 6)),
    Scene("eight equal ETs", tuple(at(block, 1016) for block in range(NUM_BLOCKS)), (0, 1)),
    Scene("one photon", (at(2, 400), at(5, 500, ELECTRON)), None),
    Scene("no photon", (at(1, 500, ELECTRON), at(6, 600, NO_FLAG)), None),
    Scene("background only", (), None),
)


@cocotb.test()
async def ranking(dut):
    """Top two photons pair, equal ETs go to the lower block, fewer than two: no tag."""
    banks = [pi0_bank(0), pi0_bank(1)]
    *_, tally = await run_scenes(dut, "ranking", RANK_SCENES, banks)
    require(tally, {1: ("tagged", "no pair"), 2: ("tagged", "no pair")})


# ----------------------------------------------------------------------------
# Largest separations
# ----------------------------------------------------------------------------
# Each group has one M, whatever the order of lead and partner.
SPAN_COLUMNS = 73_980_000
SPAN_ROWS    = 186_434_000
SPAN_CORNERS = 1_204_976_000
SPAN_LARGEST = 1_241_183_394
SPAN_SCENES = (
    Scene("columns 0 and 15, lead left", (Placed(0, 5, 600), Placed(15, 12, 450)), (0, 3)),
    Scene("columns 0 and 15, lead right", (Placed(15, 12, 600), Placed(0, 5, 450)), (3, 0)),
    Scene("columns 15 and 0, lead right", (Placed(15, 5, 600), Placed(0, 12, 450)), (1, 2)),
    Scene("columns 15 and 0, lead left", (Placed(0, 12, 600), Placed(15, 5, 450)), (2, 1)),
    Scene("columns 0 and 15 in a row", (Placed(0, 20, 600), Placed(15, 20, 548)), (4, 5)),
    Scene("columns 15 and 0 in a row", (Placed(15, 28, 600), Placed(0, 28, 548)), (7, 6)),
    Scene("rows 0 and 31, lead below", (Placed(2, 0, 620), Placed(5, 31, 310)), (0, 6)),
    Scene("rows 0 and 31, lead above", (Placed(5, 31, 620), Placed(2, 0, 310)), (6, 0)),
    Scene("rows 0 and 31 leftwards", (Placed(13, 0, 620), Placed(10, 31, 310)), (1, 7)),
    Scene("rows 31 and 0 rightwards", (Placed(10, 31, 620), Placed(13, 0, 310)), (7, 1)),
    Scene("rows 0 and 31 in a column", (Placed(7, 0, 500), Placed(7, 31, 388)), (0, 6)),
    Scene("rows 31 and 0 in a column", (Placed(8, 31, 500), Placed(8, 0, 388)), (7, 1)),
    Scene("corners, lead lower left", (Placed(0, 0, 1016), Placed(15, 31, 1000)), (0, 7)),
    Scene("corners, lead upper right", (Placed(15, 31, 1016), Placed(0, 0, 1000)), (7, 0)),
    Scene("corners, lead lower right", (Placed(15, 0, 1016), Placed(0, 31, 1000)), (1, 6)),
    Scene("corners, lead upper left", (Placed(0, 31, 1016), Placed(15, 0, 1000)), (6, 1)),
    Scene("corners saturated", (Placed(0, 0, SATURATED), Placed(15, 31, SATURATED)), (0, 7)),
    Scene("corners saturated crossed", (Placed(15, 0, SATURATED), Placed(0, 31, SATURATED)),
          (1, 6)),
)


@cocotb.test()
async def largest_separations(dut):
    """Columns 0 and 15, rows 0 and 31 and the corners, both orders, one-value windows."""
    banks = [pi0_bank(0, (mass, mass))
             for mass in (SPAN_COLUMNS, SPAN_ROWS, SPAN_CORNERS, SPAN_LARGEST)]
    *_, tally = await run_scenes(dut, "largest_separations", SPAN_SCENES, banks)
    require(tally, {epoch: ("tagged", "pair not tagged") for epoch in range(1, 5)})


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [
    "mass_window_2x2",
    "mass_window_3x3",
    "photon_rule",
    "ranking",
    "largest_separations",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_pi0(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)

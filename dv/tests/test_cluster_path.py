# ============================================================================
# test_cluster_path.py : cluster path at the pins on clean lanes
# ============================================================================
from dataclasses import dataclass, field, replace
from typing import Dict, List, Optional, Tuple

import cocotb
import numpy as np
import pytest

import sim
from model import cluster, frames, showers
from model.config import BankConfig
from model.frames import FrameType, Mode, OutLane
from tb.cases import pid_table, seed_of, tower_images
from tb.env import Delay, Env

# ----------------------------------------------------------------------------
# Register map of the interface specification
# ----------------------------------------------------------------------------
REG_CONTROL       = 0x008
REG_STATUS        = 0x00C
REG_COMMIT_BX     = 0x010
REG_IRQ_STATUS    = 0x020
REG_IRQ_ENABLE    = 0x024
REG_PARITY_STATUS = 0x028

SHADOW            = 0x1000
BK_MODE           = 0x000
BK_FRACTION       = 0x004
BK_LANE_ENABLE    = 0x008
BK_OUT_LANE_ID    = 0x010
BK_ADJ0           = 0x200
BK_PID_LUT0       = 0x300

CTRL_ARM          = 1 << 0
CTRL_PARITY_INJ   = 1 << 2
STAT_ARMED        = 1 << 0
STAT_SHADOW_FREE  = 1 << 1
STAT_PARITY_INJ   = 1 << 12
IRQ_PARITY        = 1 << 0
PARITY_VALID      = 1 << 0

RESET_BANK_WORDS = {BK_MODE: 0, BK_FRACTION: 0, BK_LANE_ENABLE: 0, BK_OUT_LANE_ID: 0,
                    **{BK_ADJ0 + 4 * row: 0xFFFFFFFF for row in range(32)},
                    **{BK_PID_LUT0 + 4 * word: 0 for word in range(16)}}

# ----------------------------------------------------------------------------
# Timing
# ----------------------------------------------------------------------------
CLEAN_DELAY    = Delay(h_left=1, h_down=2, align=4, phase=0)
MAIN_TO_HEADER = 32
LATENCY_TOTAL  = 38
LATENCY_LIMIT  = 39
OUT_LANE_IDS   = [5, 6, 7, 9]


# ----------------------------------------------------------------------------
# Banks
# ----------------------------------------------------------------------------
def used_lanes(mode: int) -> List[int]:
    return [lane for lane in range(frames.NUM_LANES) if frames.input_type(mode, lane) is not None]


def bank_for(mode: int, **changes) -> BankConfig:
    enable = sum(1 << lane for lane in used_lanes(mode))
    bank = BankConfig(chip_mode=mode, lane_enable=enable, out_lane_id=list(OUT_LANE_IDS))
    return replace(bank, **changes)


def bank_words(bank: BankConfig) -> Dict[int, int]:
    words = {
        BK_MODE: (bank.chip_mode | bank.cluster3 << 2 | bank.erase << 3 | bank.polarity << 4),
        BK_FRACTION: bank.fraction,
        BK_LANE_ENABLE: bank.lane_enable,
        BK_OUT_LANE_ID: sum(lane_id << (8 * index) for index, lane_id in enumerate(bank.out_lane_id)),
    }
    for row in range(32):
        words[BK_ADJ0 + 4 * row] = sum(int(bank.join_right[row][column]) << column
                                       | int(bank.join_up[row][column]) << (16 + column)
                                       for column in range(16))
    for word in range(16):
        words[BK_PID_LUT0 + 4 * word] = sum((bank.pid_lut[16 * word + entry] & 3) << (2 * entry)
                                            for entry in range(16))
    return words


def with_masks(bank: BankConfig, masks) -> BankConfig:
    join_right, join_up = masks
    return replace(bank, join_right=np.asarray(join_right).tolist(),
                   join_up=np.asarray(join_up).tolist())


def random_lut(rng, empty: float = 0.3) -> List[int]:
    lut = rng.integers(1, 4, size=256)
    lut[rng.random(256) < empty] = 0
    return [int(value) for value in lut]


def match_lut() -> List[int]:
    """Electron on any matched cell, photon on preshower without a match."""
    return pid_table("match")


# ----------------------------------------------------------------------------
# Stimulus
# ----------------------------------------------------------------------------
def ecal_lanes(towers, rng, preshower_occupancy: float = 0.2, junk: bool = False):
    preshower, bipad = showers.preshower_bits(rng, towers, occupancy=preshower_occupancy)
    lanes = showers.crossing_payloads(towers, preshower, bipad)
    if junk:
        # bits that the receiver must ignore: halo row beyond the corner, preshower bits 1254 up
        lanes[16][4] |= int(rng.integers(1, 1 << 24)) << 8
        lanes[16][5:8] = [int(word) for word in rng.integers(0, 1 << 32, size=3)]
        lanes[22][7] |= int(rng.integers(1, 1 << 26)) << 6
    return lanes


def hcal_lanes(towers, rng):
    """Towers plus random unerased ECAL maxima on logical lanes 18 to 21."""
    lanes = showers.crossing_payloads(towers)
    for lane in range(18, 22):
        lanes[lane] = [int(word) for word in rng.integers(0, 1 << 18, size=8)]
    return lanes


def mixed_images(rng):
    """Random showers interleaved with ties, plateaus, fractions and saturation."""
    crafted = [towers for _, towers in showers.tie_images(rng, tower_images("ties"))
               + showers.fraction_images(rng, tower_images("fractions"))]
    crafted.append(showers.saturated_image())
    count = 0
    while True:
        if count % 3 == 2:
            yield crafted[(count // 3) % len(crafted)]
        else:
            yield showers.shower_image(rng, showers=int(rng.integers(2, 12)))
        count += 1


# ----------------------------------------------------------------------------
# Run plan and result
# ----------------------------------------------------------------------------
@dataclass
class Plan:
    mode: int
    banks: List[BankConfig]
    lanes: List[List[List[int]]]
    delay: Delay = field(default_factory=lambda: replace(CLEAN_DELAY))
    latencies: Optional[List[int]] = None
    silent_lanes: tuple = ()
    parity_words: Dict[int, tuple] = field(default_factory=dict)
    commit_gap: int = 0
    irq_enable: int = 0


@dataclass
class Outcome:
    env: Env
    commits: List[int]
    expected_banks: List[BankConfig]
    irq_samples: Dict[int, int]
    bcr_cycle: int
    errors: List[str] = field(default_factory=list)

    def report(self, text: str):
        if len(self.errors) < 12:
            self.env.dut._log.error(text)
        self.errors.append(text)

    def epoch(self, crossing: int) -> int:
        return sum(1 for first in self.commits if first <= crossing)

    def crossings(self, plan: Plan):
        """(crossing, lane payloads, epoch, bank) of every crossing of a plan."""
        for crossing, lanes in enumerate(plan.lanes):
            epoch = self.epoch(crossing)
            yield crossing, lanes, epoch, self.expected_banks[epoch]


def released(lanes, bank: BankConfig, mode: int):
    used = set(used_lanes(mode))
    return [lanes[lane] if lane in used and bank.lane_enable >> lane & 1 else [0] * 8
            for lane in range(frames.NUM_LANES)]


async def program(env: Env, known: Dict[int, int], bank: BankConfig, parity_words=()):
    """Write the shadow bank where it differs from what it is known to hold."""
    for offset, value in bank_words(bank).items():
        word = (offset - BK_PID_LUT0) // 4 if offset >= BK_PID_LUT0 else None
        if word in parity_words:
            await env.write(REG_CONTROL, CTRL_PARITY_INJ)
            assert await env.read(REG_STATUS) & STAT_PARITY_INJ, "PARITY_INJECT not pending"
        elif known.get(offset) == value:
            continue
        await env.write(SHADOW + offset, value)
        known[offset] = value
    assert not await env.read(REG_STATUS) & STAT_PARITY_INJ, "PARITY_INJECT still pending"


async def commit(env: Env, epoch: int) -> int:
    """Arm a commit a few crossings ahead and wait until it fires. Returns its crossing."""
    current, _ = env.timeline.locate(env.cycle)
    first = current + 3
    await env.write(REG_COMMIT_BX, env.timeline.bx(first))
    await env.write(REG_CONTROL, CTRL_ARM)
    for _ in range(200):
        status = await env.read(REG_STATUS)
        if not status & STAT_ARMED:
            break
        await env.cycles(10)
    assert not status & STAT_ARMED, "commit never fired"
    assert (status >> 4) & 0xF == epoch, f"epoch {status >> 4 & 0xF} after commit, not {epoch}"
    return first


async def wait_shadow_free(env: Env):
    for _ in range(200):
        if await env.read(REG_STATUS) & STAT_SHADOW_FREE:
            return
        await env.cycles(10)
    raise AssertionError("shadow bank never became free")


async def plan_env(dut, plan: Plan) -> Env:
    """Environment out of reset with the DELAY, lane latencies and chip mode of a plan."""
    env = Env(dut, seed=cocotb.RANDOM_SEED)
    await env.start()
    await env.reset()
    if plan.delay != env.delay:
        await env.set_delay(plan.delay)

    latencies = plan.latencies or [(3 * lane) % 8 for lane in range(frames.NUM_LANES)]
    env.serializer.setup_mode(plan.mode)
    for lane in used_lanes(plan.mode):
        await env.set_lane_latency(lane, latencies[lane])
    return env


async def irq_record(env: Env, plan: Plan) -> Dict[int, int]:
    """The irq pin per cycle from now on, with IRQ_ENABLE written from the plan."""
    samples = {}
    env.add_sampler(lambda cycle: samples.__setitem__(cycle, int(env.dut.irq.value)))
    if plan.irq_enable:
        await env.write(REG_IRQ_ENABLE, plan.irq_enable)
    return samples


async def commit_banks(env: Env, plan: Plan, write_bank) -> Tuple[int, List[int]]:
    """The first bank before the BCR, then a commit per bank once the shadow is free.

    Crossing 0 is the first one after the first BCR's window (Env.sync).
    ``write_bank(known, bank, index)`` programs the shadow bank. Returns the
    BCR cycle and the first crossing of every commit.
    """
    known = [dict(RESET_BANK_WORDS), dict(RESET_BANK_WORDS)]
    await write_bank(known[1], plan.banks[0], 0)
    await env.sync()
    bcr_cycle = env.last_bcr
    env.serializer.start(0, last=len(plan.lanes) - 1)

    commits = []
    for index, bank in enumerate(plan.banks):
        if index:
            await wait_shadow_free(env)
            await env.cycles(plan.commit_gap * frames.PHASES)
            await write_bank(known[(index + 1) & 1], bank, index)
        commits.append(await commit(env, index + 1))
    return bcr_cycle, commits


async def outcome_at_end(env: Env, plan: Plan, commits: List[int], irq_samples: Dict[int, int],
                         bcr_cycle: int) -> Outcome:
    """Wait for the maxima frame of the last crossing."""
    last = len(plan.lanes) - 1
    await env.until(env.header_cycle(OutLane.MAXIMA, last) + 2 * frames.PHASES)
    banks = [BankConfig()] + list(plan.banks)
    return Outcome(env, commits, banks, irq_samples, bcr_cycle)


async def execute(dut, plan: Plan) -> Outcome:
    env = await plan_env(dut, plan)
    for lane in plan.silent_lanes:
        env.serializer.setup(lane, active=False)
    for crossing, lanes in enumerate(plan.lanes):
        for lane in used_lanes(plan.mode):
            env.serializer.set_payload(lane, crossing, lanes[lane])
    irq_samples = await irq_record(env, plan)

    async def write_bank(known: Dict[int, int], bank: BankConfig, index: int):
        await program(env, known, bank, plan.parity_words.get(index, ()))

    bcr_cycle, commits = await commit_banks(env, plan, write_bank)
    return await outcome_at_end(env, plan, commits, irq_samples, bcr_cycle)


# ----------------------------------------------------------------------------
# Checks
# ----------------------------------------------------------------------------
def expected_results(plan: Plan, outcome: Outcome):
    """(epoch, bank, model result, degraded) of every crossing."""
    results = []
    for _, lanes, epoch, bank in outcome.crossings(plan):
        result = cluster.crossing_result(released(lanes, bank, bank.chip_mode), bank)
        results.append((epoch, bank, result, result.parity_error))
    return results


def check_frames(outcome: Outcome, results) -> None:
    """Maxima and candidate lanes of every crossing, at their fixed header cycle."""
    env = outcome.env
    for lane in (OutLane.MAXIMA, OutLane.CANDIDATES):
        # the DELAY write before the BCR may cut the frames of the free-running timeline
        for cycle, text in env.monitors[lane].errors:
            if cycle >= outcome.bcr_cycle:
                outcome.report(f"cycle {cycle}: {text}")
        received = {item.cycle: item for item in env.monitors[lane].frames}

        for crossing, (epoch, bank, result, degraded) in enumerate(results):
            if lane == OutLane.MAXIMA:
                want = (int(FrameType.MAXIMA), int(degraded), result.max_words)
            elif bank.chip_mode == Mode.ECAL:
                want = (int(FrameType.UNERASED), int(degraded), result.unerased_words)
            else:
                want = (int(FrameType.IDLE), 0, [0] * 8)
            want = (env.timeline.bx(crossing), bank.out_lane_id[lane], epoch) + want

            cycle = env.header_cycle(lane, crossing)
            item = received.get(cycle)
            if item is None:
                outcome.report(f"{lane.name} crossing {crossing}: no header in cycle {cycle}")
                continue
            frame = item.frame
            seen = (frame.bx, frame.lane_id, frame.epoch, frame.ftype, frame.degraded,
                    frame.payload)
            if seen != want:
                outcome.report(f"{lane.name} crossing {crossing} (bx, lane id, epoch, type, "
                               f"degraded, payload): seen {describe(seen)}, "
                               f"expected {describe(want)}")


async def check_parity_clear(outcome: Outcome) -> None:
    """irq high after a parity error, then PARITY_STATUS cleared by writing 1 to VALID."""
    env = outcome.env
    if not int(env.dut.irq.value):
        outcome.report("irq low after the parity error")
    await env.write(REG_PARITY_STATUS, PARITY_VALID)
    if await env.read(REG_PARITY_STATUS):
        outcome.report("PARITY_STATUS not cleared by writing 1 to VALID")


def describe(fields) -> str:
    *head, payload = fields
    return f"{tuple(head)} [{' '.join(f'{word:05x}' for word in payload)}]"


def finish(outcome: Outcome) -> None:
    errors = outcome.errors
    assert not errors, f"{len(errors)} mismatches, first: {errors[0]}"


async def run_and_check(dut, plan: Plan):
    outcome = await execute(dut, plan)
    results = expected_results(plan, outcome)
    check_frames(outcome, results)
    finish(outcome)
    dut._log.info("%d crossings checked, commits at crossings %s", len(plan.lanes),
                  outcome.commits)
    return outcome, results


def tied_blocks(lanes, bank: BankConfig) -> int:
    """Blocks whose highest nonzero candidate ET is reached at two or more addresses."""
    towers = cluster.tower_image(lanes)
    join_right, join_up = cluster.mask_arrays(bank)
    if bank.cluster3:
        _, et, _ = cluster.sums_3x3(towers, join_right, join_up)
        qualified = cluster.local_maxima(towers, join_right, join_up, bank.fraction)
    else:
        et, _ = cluster.sums_2x2(towers, join_right, join_up)
        qualified = np.ones(et.shape, dtype=bool)
    ranked = np.where(qualified, et, -1)
    count = 0
    for block in range(cluster.NUM_BLOCKS):
        rows = slice(8 * (block // 2), 8 * (block // 2) + 8)
        columns = slice(8 * (block % 2), 8 * (block % 2) + 8)
        values = ranked[rows, columns]
        count += values.max() > 0 and (values == values.max()).sum() > 1
    return count


def count_fields(results, epochs):
    """(maxima with ET, erased maxima, photon flags, electron flags) over some epochs."""
    totals = [0, 0, 0, 0]
    for epoch, _, result, _ in results:
        if epoch not in epochs:
            continue
        for kept, found in zip(result.max_words, result.unerased_words):
            totals[0] += bool(found & 0x3FF)
            totals[1] += bool(found & 0x3FF) and not kept & 0x3FF
            totals[2] += bool(found >> 16 & 1)
            totals[3] += bool(found >> 17 & 1)
    return totals


# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
@cocotb.test()
async def random_crossings_2x2(dut):
    """Random showers in 2x2 mode, random and cell-size masks, random LUT, unused bits set."""
    rng = np.random.default_rng(seed_of("test_cluster_path", "random_crossings_2x2"))
    images = mixed_images(rng)
    lanes = [ecal_lanes(next(images), rng, junk=True) for _ in range(70)]
    banks = [with_masks(bank_for(Mode.ECAL, pid_lut=random_lut(rng)), showers.random_masks(rng)),
             with_masks(bank_for(Mode.ECAL, pid_lut=random_lut(rng), polarity=1),
                        showers.cell_size_masks((3, 11), (7, 20)))]
    await run_and_check(dut, Plan(Mode.ECAL, banks, lanes))


@cocotb.test()
async def random_crossings_3x3(dut):
    """Random showers in 3x3 mode with erase, two fractions, random masks, unused bits set."""
    rng = np.random.default_rng(seed_of("test_cluster_path", "random_crossings_3x3"))
    images = mixed_images(rng)
    lanes = [ecal_lanes(next(images), rng, junk=True) for _ in range(70)]
    banks = [bank_for(Mode.ECAL, cluster3=1, fraction=20, erase=1, pid_lut=random_lut(rng)),
             with_masks(bank_for(Mode.ECAL, cluster3=1, fraction=48, pid_lut=random_lut(rng)),
                        showers.random_masks(rng, 0.7))]
    await run_and_check(dut, Plan(Mode.ECAL, banks, lanes))


@cocotb.test()
async def equal_maxima_and_saturation(dut):
    """Several equal maxima per block and all towers saturated, in both modes."""
    rng = np.random.default_rng(seed_of("test_cluster_path", "equal_maxima_and_saturation"))
    crafted = [towers for _, towers in showers.tie_images(rng, tower_images("ties"))]
    crafted.append(showers.saturated_image())
    lanes = [ecal_lanes(crafted[index % len(crafted)], rng) for index in range(40)]
    banks = [bank_for(Mode.ECAL, pid_lut=random_lut(rng)),
             bank_for(Mode.ECAL, cluster3=1, fraction=16, pid_lut=random_lut(rng))]
    plan = Plan(Mode.ECAL, banks, lanes)
    _, results = await run_and_check(dut, plan)

    # the stimulus must hold blocks whose highest ET is reached at several addresses
    for epoch in (1, 2):
        ties = sum(tied_blocks(plan.lanes[crossing], bank)
                   for crossing, (crossing_epoch, bank, _, _) in enumerate(results)
                   if crossing_epoch == epoch)
        assert ties, f"epoch {epoch}: no block with equal maxima"


async def saturated_centers(dut, fractions):
    rng = np.random.default_rng(seed_of("test_cluster_path", "saturated_centers")
                                + fractions[0])
    crafted = [towers for _, towers in showers.fraction_images(rng, tower_images("fractions"))]
    crafted.append(showers.saturated_image())
    lanes = [ecal_lanes(crafted[index % len(crafted)], rng) for index in range(36)]
    banks = [bank_for(Mode.ECAL, cluster3=1, fraction=fraction, pid_lut=random_lut(rng))
             for fraction in fractions]
    await run_and_check(dut, Plan(Mode.ECAL, banks, lanes))


@cocotb.test()
async def saturated_center_fractions_0_32(dut):
    """Saturated 3x3 centers pass the fraction test at fractions 0 and 32."""
    await saturated_centers(dut, (0, 32))


@cocotb.test()
async def saturated_center_fractions_1_63(dut):
    """Saturated 3x3 centers pass the fraction test at fractions 1 and 63."""
    await saturated_centers(dut, (1, 63))


@cocotb.test()
async def halo_disabled_at_split(dut):
    """Halo lanes off and edge masks cleared: no halo energy, never degraded."""
    rng = np.random.default_rng(seed_of("test_cluster_path", "halo_disabled_at_split"))
    lanes = []
    for _ in range(60):
        towers = showers.shower_image(rng)
        # heavy halo so that any leak changes the edge clusters
        towers[32, :] = rng.integers(100, 256, size=17)
        towers[:, 16] = rng.integers(100, 256, size=33)
        towers[31, :] = np.maximum(towers[31, :], rng.integers(0, 90, size=17))
        towers[:, 15] = np.maximum(towers[:, 15], rng.integers(0, 90, size=33))
        lanes.append(ecal_lanes(towers, rng))

    enable = bank_for(Mode.ECAL).lane_enable & ~(1 << 16 | 1 << 17)
    join_right, join_up = showers.cell_size_masks()
    join_right[:, 15] = 0
    join_up[31, :] = 0
    banks = [with_masks(bank_for(Mode.ECAL, lane_enable=enable, pid_lut=random_lut(rng)),
                        (join_right, join_up)),
             with_masks(bank_for(Mode.ECAL, lane_enable=enable, cluster3=1, fraction=16,
                                 pid_lut=random_lut(rng)), (join_right, join_up)),
             bank_for(Mode.ECAL, lane_enable=enable, pid_lut=random_lut(rng))]
    # lane 16 keeps sending and lane 17 is silent. The last bank keeps the edge
    # masks joined, so only the lane enables keep the halo out.
    await run_and_check(dut, Plan(Mode.ECAL, banks, lanes, silent_lanes=(17,)))


@cocotb.test()
async def cell_size_boundaries(dut):
    """Showers across cell-size boundaries set by the masks, both modes."""
    rng = np.random.default_rng(seed_of("test_cluster_path", "cell_size_boundaries"))
    column_breaks, row_breaks = (2, 7, 12), (5, 15, 16, 27)
    lanes = []
    for index in range(40):
        towers = showers.shower_image(rng, showers=3)
        for _ in range(4):
            column = int(rng.choice(column_breaks)) + int(rng.integers(0, 2))
            row = int(rng.choice(row_breaks)) + int(rng.integers(0, 2))
            showers.add_shower(towers, rng, column, row, int(rng.integers(100, 700)))
        lanes.append(ecal_lanes(towers, rng))
    masks = showers.cell_size_masks(column_breaks, row_breaks)
    banks = [with_masks(bank_for(Mode.ECAL, pid_lut=random_lut(rng)), masks),
             with_masks(bank_for(Mode.ECAL, cluster3=1, fraction=8, pid_lut=random_lut(rng)),
                        masks)]
    await run_and_check(dut, Plan(Mode.ECAL, banks, lanes))


@cocotb.test()
async def magnet_polarity(dut):
    """The bending side follows MODE.MAGNET_POLARITY in both cluster modes."""
    rng = np.random.default_rng(seed_of("test_cluster_path", "magnet_polarity"))
    lanes = [ecal_lanes(showers.shower_image(rng, showers=8), rng, 0.35) for _ in range(90)]
    banks = [bank_for(Mode.ECAL, polarity=0, pid_lut=match_lut()),
             bank_for(Mode.ECAL, polarity=1, pid_lut=match_lut()),
             bank_for(Mode.ECAL, polarity=1, cluster3=1, pid_lut=match_lut()),
             bank_for(Mode.ECAL, polarity=0, cluster3=1, pid_lut=match_lut())]
    plan = Plan(Mode.ECAL, banks, lanes)
    _, results = await run_and_check(dut, plan)

    # the stimulus must tell the two sides apart in every epoch
    for epoch in range(1, len(banks) + 1):
        differ = 0
        for crossing, (crossing_epoch, bank, result, _) in enumerate(results):
            if crossing_epoch != epoch:
                continue
            flipped = replace(bank, polarity=1 - bank.polarity)
            other = cluster.crossing_result(released(plan.lanes[crossing], bank, Mode.ECAL),
                                            flipped)
            differ += other.max_words != result.max_words
        assert differ, f"epoch {epoch}: no crossing depends on the polarity"


@cocotb.test()
async def pid_lut_and_erase(dut):
    """LUT flags reach the maxima, and erase zeroes maxima without a flag."""
    rng = np.random.default_rng(seed_of("test_cluster_path", "pid_lut_and_erase"))
    lanes = [ecal_lanes(showers.shower_image(rng, showers=8), rng, 0.3) for _ in range(50)]
    banks = [bank_for(Mode.ECAL, erase=1, pid_lut=random_lut(rng, 0.5)),
             bank_for(Mode.ECAL, erase=1, cluster3=1, fraction=12, pid_lut=random_lut(rng, 0.5))]
    _, results = await run_and_check(dut, Plan(Mode.ECAL, banks, lanes))

    for epoch in (1, 2):
        found, erased, photons, electrons = count_fields(results, {epoch})
        assert erased and photons and electrons, \
            f"epoch {epoch}: {found} maxima, {erased} erased, {photons} photons, {electrons} electrons"


@cocotb.test()
async def parity_error_in_active_bank(dut):
    """A LUT word written with inverted parity: flags 0, degraded, status and irq."""
    rng = np.random.default_rng(seed_of("test_cluster_path", "parity_error_in_active_bank"))
    bad_word = 0xA
    bad_entry = 0xAA
    hit = 30
    lanes = []
    for crossing in range(45):
        towers = showers.shower_image(rng, showers=4, max_energy=300)
        preshower = np.zeros((cluster.PS_ROWS, cluster.PS_COLS), dtype=np.int64)
        bipad = np.zeros_like(preshower)
        if crossing == hit:
            # a saturated tower at (10, 12) makes (9, 11) the anchor of block 3, and
            # its cells 1 and 3 get preshower and bi-pad bits
            towers[12, 10] = 255
            for column, row in ((10, 11), (10, 12)):
                preshower[row, column + 1] = 1
                bipad[row, column + 1] = 1
        lanes.append(showers.crossing_payloads(towers, preshower, bipad))

    lut = [3] * 256
    bank = bank_for(Mode.ECAL, pid_lut=lut,
                    pid_parity_bad=[entry // 16 == bad_word for entry in range(256)])
    plan = Plan(Mode.ECAL, [bank], lanes, parity_words={0: (bad_word,)}, irq_enable=IRQ_PARITY)
    outcome = await execute(dut, plan)
    results = expected_results(plan, outcome)
    env = outcome.env

    # only the chosen crossing reads a bad entry
    degraded = [crossing for crossing, (_, _, result, _) in enumerate(results)
                if result.parity_error]
    assert degraded == [hit] and results[hit][2].parity_addresses == [bad_entry], \
        f"stimulus reads bad entries in crossings {degraded}"
    check_frames(outcome, results)

    status = await env.read(REG_PARITY_STATUS)
    want = PARITY_VALID | 0 << 1 | (results[hit][0] & 1) << 4 | bad_entry << 8
    if status != want:
        outcome.report(f"PARITY_STATUS 0x{status:08x}, expected 0x{want:08x}")
    if not await env.read(REG_IRQ_STATUS) & IRQ_PARITY:
        outcome.report("IRQ_STATUS.PARITY not set")

    # irq stays low until the crossing is released, and is high at the end
    release = env.header_cycle(OutLane.MAXIMA, hit) - MAIN_TO_HEADER
    early = [cycle for cycle, value in outcome.irq_samples.items() if value and cycle < release]
    if early:
        outcome.report(f"irq high in cycle {early[0]}, before crossing {hit} was released")
    await check_parity_clear(outcome)
    finish(outcome)


@cocotb.test()
async def hcal_mode(dut):
    """HCAL mode: maxima with flags 0 and no erase, candidate lane idle."""
    rng = np.random.default_rng(seed_of("test_cluster_path", "hcal_mode"))
    images = mixed_images(rng)
    lanes = [hcal_lanes(next(images), rng) for _ in range(60)]
    banks = [bank_for(Mode.HCAL, erase=1, pid_lut=[3] * 256),
             with_masks(bank_for(Mode.HCAL, cluster3=1, fraction=24, erase=1, pid_lut=[1] * 256),
                        showers.random_masks(rng))]
    _, results = await run_and_check(dut, Plan(Mode.HCAL, banks, lanes))
    assert count_fields(results, {1, 2})[0], "no HCAL maximum with ET"


@cocotb.test()
async def no_dead_time(dut):
    """2,000 consecutive crossings with every tower nonzero, every frame checked."""
    rng = np.random.default_rng(seed_of("test_cluster_path", "no_dead_time"))
    count = 2000
    lanes = [ecal_lanes(showers.full_image(rng), rng) for _ in range(count + 6)]
    banks = [bank_for(Mode.ECAL, pid_lut=random_lut(rng)),
             bank_for(Mode.ECAL, cluster3=1, fraction=10, erase=1, pid_lut=random_lut(rng))]
    plan = Plan(Mode.ECAL, banks, lanes, commit_gap=count // 2)
    _, results = await run_and_check(dut, plan)

    checked = [crossing for crossing, (epoch, _, _, _) in enumerate(results) if epoch]
    assert len(checked) >= count, f"only {len(checked)} crossings under a programmed bank"


async def minimum_alignment(dut, mode, phase, lanes_of):
    """Latency at the minimum alignment: release check five cycles after the last CRC."""
    rng = np.random.default_rng(seed_of("test_cluster_path", "minimum_alignment") + mode)
    latest = 10 * 2 + phase - 5 - (frames.FRAME_WORDS - 1)
    latencies = [int(value) for value in rng.integers(0, latest + 1, size=frames.NUM_LANES)]
    latencies[0] = latencies[17] = latest
    images = mixed_images(rng)
    lanes = [lanes_of(next(images), rng) for _ in range(40)]
    banks = [bank_for(mode, pid_lut=random_lut(rng)),
             bank_for(mode, cluster3=1, fraction=16, pid_lut=random_lut(rng))]
    plan = Plan(mode, banks, lanes, delay=Delay(h_left=1, h_down=1, align=2, phase=phase),
                latencies=latencies)
    outcome, results = await run_and_check(dut, plan)

    env = outcome.env
    received = {item.cycle: item for item in env.monitors[OutLane.MAXIMA].frames}
    measured = set()
    for crossing in range(len(lanes)):
        last_word = max(env.serializer.sent[(lane, crossing)].cycle + frames.PAYLOAD_WORDS
                        for lane in used_lanes(mode))
        header = env.header_cycle(OutLane.MAXIMA, crossing)
        if header in received:
            measured.add(header - last_word)
    dut._log.info("latency from the last payload word to the maxima header: %s", measured)
    assert len(measured) == 1 and max(measured) <= LATENCY_LIMIT, \
        f"latencies {sorted(measured)}, limit {LATENCY_LIMIT}"
    assert measured == {LATENCY_TOTAL}, f"latencies {sorted(measured)}"


@cocotb.test()
async def latency_ecal(dut):
    """ECAL latency at the minimum alignment, release phase 0."""
    await minimum_alignment(dut, Mode.ECAL, 0, ecal_lanes)


@cocotb.test()
async def latency_hcal(dut):
    """HCAL latency at the minimum alignment, release phase 3."""
    await minimum_alignment(dut, Mode.HCAL, 3, hcal_lanes)


# ----------------------------------------------------------------------------
# pytest entry
# ----------------------------------------------------------------------------
TESTS = [
    "random_crossings_2x2",
    "random_crossings_3x3",
    "equal_maxima_and_saturation",
    "saturated_center_fractions_0_32",
    "saturated_center_fractions_1_63",
    "halo_disabled_at_split",
    "cell_size_boundaries",
    "magnet_polarity",
    "pid_lut_and_erase",
    "parity_error_in_active_bank",
    "hcal_mode",
    "no_dead_time",
    "latency_ecal",
    "latency_hcal",
]


@pytest.mark.parametrize("testcase", TESTS)
def test_cluster_path(testcase):
    sim.run(sim.TOP, __file__, testcase=testcase)
